// Parameter sets of the top-level benches: one packed value carries every parameter of
// vestige_clamp, so the harness, the models and each bench take one parameter, and a bench at
// another set is a few lines. Also the companion DRs that the harness puts on the extension port.
package vc_top_cfg_pkg;
  import vc_pkg::*;

  // ------------------------------------------------------------------------------------------
  // API (stable)
  //   vc_top_cfg_t                  every parameter of the block, opcodes MAX_IR_LEN wide
  //   VC_TOP_CFG_DEFAULT            the specification's defaults (IR_LEN = 5)
  //   VC_TOP_CFG_P2                 the narrow set (13 pins, groups of four, 16 words, ...)
  //   cfg_num_groups(cfg)           ceil(num_pins / pins_per_ctrl)
  //   cfg_group_width(cfg, group)   pins of a group: pins_per_ctrl, fewer in a short last group
  //   cfg_group_mask(cfg, group)    DRIVE data bits that exist for a group (others reserved)
  //   cfg_has_isolation(cfg)        1 when there is a CORE_CTRL field (core-input isolation)
  //   ext_dr_len(ext), ext_capture(ext)   the harness's companion DR behind extension ext
  // ------------------------------------------------------------------------------------------

  localparam int unsigned NUM_STD_INSTR = int'(INSTR_EXT);  // BYPASS .. IC_RESET
  localparam int unsigned EXT_DR_MAX = 32;

  typedef logic [NUM_STD_INSTR-1:0][MAX_IR_LEN-1:0] opcode_table_t;  // indexed by instr_e

  typedef struct packed {
    int unsigned                        num_pins;
    int unsigned                        pins_per_ctrl;
    int unsigned                        cmd_depth;
    int unsigned                        rst_cycles;
    int unsigned                        ir_len;
    logic [31:0]                        idcode;
    int unsigned                        num_fields;
    logic [MAX_FIELDS*FIELD_W-1:0]      field_reset;
    logic                               ctrl_preset;
    opcode_table_t                      opcode;
    int unsigned                        ext_count;
    logic [MAX_EXT-1:0][MAX_IR_LEN-1:0] ext_opcode;
    logic [MAX_EXT-1:0][1:0]            ext_class;
    // An opcode in no table, for the unknown-opcode tests: it decodes exactly as BYPASS.
    logic [MAX_IR_LEN-1:0]              op_unknown;
  } vc_top_cfg_t;

  function automatic opcode_table_t default_opcodes();
    opcode_table_t table_value;
    table_value = '0;
    table_value[INSTR_BYPASS] = MAX_IR_LEN'({IR_LEN_DEFAULT{1'b1}});
    table_value[INSTR_IDCODE] = MAX_IR_LEN'(OP_IDCODE_DEFAULT);
    table_value[INSTR_SAMPLE_PRELOAD] = MAX_IR_LEN'(OP_SAMPLE_PRELOAD_DEFAULT);
    table_value[INSTR_EXTEST] = MAX_IR_LEN'(OP_EXTEST_DEFAULT);
    table_value[INSTR_CLAMP] = MAX_IR_LEN'(OP_CLAMP_DEFAULT);
    table_value[INSTR_HIGHZ] = MAX_IR_LEN'(OP_HIGHZ_DEFAULT);
    table_value[INSTR_CLAMP_HOLD] = MAX_IR_LEN'(OP_CLAMP_HOLD_DEFAULT);
    table_value[INSTR_CLAMP_RELEASE] = MAX_IR_LEN'(OP_CLAMP_RELEASE_DEFAULT);
    table_value[INSTR_INIT_SETUP] = MAX_IR_LEN'(OP_INIT_SETUP_DEFAULT);
    table_value[INSTR_INIT_RUN] = MAX_IR_LEN'(OP_INIT_RUN_DEFAULT);
    table_value[INSTR_IC_RESET] = MAX_IR_LEN'(OP_IC_RESET_DEFAULT);
    return table_value;
  endfunction

  localparam vc_top_cfg_t VC_TOP_CFG_DEFAULT = '{
      num_pins: NUM_PINS_DEFAULT,
      pins_per_ctrl: PINS_PER_CTRL_DEFAULT,
      cmd_depth: CMD_DEPTH_DEFAULT,
      rst_cycles: RST_CYCLES_DEFAULT,
      ir_len: IR_LEN_DEFAULT,
      idcode: IDCODE_DEFAULT,
      num_fields: NUM_FIELDS_DEFAULT,
      field_reset: (MAX_FIELDS * FIELD_W)'(FIELD_RESET_DEFAULT),
      ctrl_preset: 1'b0,
      opcode: default_opcodes(),
      ext_count: EXT_COUNT_DEFAULT,
      ext_opcode: (MAX_EXT * MAX_IR_LEN)'(OP_EXT0_DEFAULT),
      ext_class: '0,
      op_unknown: MAX_IR_LEN'(5'b10111)
  };

  // The narrow set. IR_LEN = 6 with every opcode moved off its default; several take an opcode
  // that is another instruction's default (HIGHZ has IC_RESET's, IC_RESET SAMPLE/PRELOAD's,
  // extension 1 IDCODE's), and the unknown opcode is EXTEST's default, so a default that leaks
  // into the decode shows. Extension 0 is high-Z class, extension 1 BSR class.
  function automatic opcode_table_t p2_opcodes();
    opcode_table_t table_value;
    table_value = '0;
    table_value[INSTR_BYPASS] = 8'h3F;
    table_value[INSTR_IDCODE] = 8'h3E;
    table_value[INSTR_SAMPLE_PRELOAD] = 8'h15;
    table_value[INSTR_EXTEST] = 8'h2A;
    table_value[INSTR_CLAMP] = 8'h33;
    table_value[INSTR_HIGHZ] = 8'h0C;
    table_value[INSTR_CLAMP_HOLD] = 8'h21;
    table_value[INSTR_CLAMP_RELEASE] = 8'h12;
    table_value[INSTR_INIT_SETUP] = 8'h27;
    table_value[INSTR_INIT_RUN] = 8'h1B;
    table_value[INSTR_IC_RESET] = 8'h02;
    return table_value;
  endfunction

  function automatic logic [MAX_EXT-1:0][MAX_IR_LEN-1:0] p2_ext_opcodes();
    logic [MAX_EXT-1:0][MAX_IR_LEN-1:0] value;
    value = '0;
    value[0] = 8'h38;
    value[1] = 8'h01;
    return value;
  endfunction

  function automatic logic [MAX_EXT-1:0][1:0] p2_ext_classes();
    logic [MAX_EXT-1:0][1:0] value;
    value = '0;
    value[0] = 2'(PIN_HIGHZ);
    value[1] = 2'(PIN_BSR);
    return value;
  endfunction

  localparam vc_top_cfg_t VC_TOP_CFG_P2 = '{
      num_pins: 13,
      pins_per_ctrl: 4,
      cmd_depth: 16,
      rst_cycles: 3,
      ir_len: 6,
      idcode: 32'h2468_ACE0,  // bit 0 given as 0: the block forces it to 1
      num_fields: 4,
      field_reset: (MAX_FIELDS * FIELD_W)'(32'h96_4B_E1_3C),
      ctrl_preset: 1'b1,
      opcode: p2_opcodes(),
      ext_count: 2,
      ext_opcode: p2_ext_opcodes(),
      ext_class: p2_ext_classes(),
      op_unknown: 8'h00
  };

  function automatic int unsigned cfg_num_groups(input vc_top_cfg_t cfg);
    return (cfg.num_pins + cfg.pins_per_ctrl - 1) / cfg.pins_per_ctrl;
  endfunction

  function automatic int unsigned cfg_group_width(input vc_top_cfg_t cfg, input int unsigned group);
    if (group >= cfg_num_groups(cfg)) return 0;
    if ((group + 1) * cfg.pins_per_ctrl <= cfg.num_pins) return cfg.pins_per_ctrl;
    return cfg.num_pins - group * cfg.pins_per_ctrl;
  endfunction

  function automatic logic [7:0] cfg_group_mask(input vc_top_cfg_t cfg, input int unsigned group);
    logic [7:0] mask;
    mask = '0;
    for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
      if (bit_index < cfg_group_width(cfg, group)) mask[bit_index] = 1'b1;
    end
    return mask;
  endfunction

  function automatic bit cfg_has_isolation(input vc_top_cfg_t cfg);
    return cfg.num_fields > int'(FIELD_CORE_CTRL);
  endfunction

  // Companion DRs of the harness: extension 0 is 8 bits capturing C5 (as the first harness had);
  // each further one is three bits longer with its own capture value.
  function automatic int unsigned ext_dr_len(input int unsigned ext);
    return 8 + 3 * ext;
  endfunction

  function automatic logic [EXT_DR_MAX-1:0] ext_capture(input int unsigned ext);
    logic [EXT_DR_MAX-1:0] value;
    value = (ext == 0) ? EXT_DR_MAX'(8'hC5) : (32'h9E37_79B9 >> ext) ^ EXT_DR_MAX'(ext);
    for (int unsigned bit_index = 0; bit_index < EXT_DR_MAX; bit_index++) begin
      if (bit_index >= ext_dr_len(ext)) value[bit_index] = 1'b0;
    end
    return value;
  endfunction

endpackage
