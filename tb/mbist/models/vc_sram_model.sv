`timescale 1ns / 1ps
// Behavioural model of the single-port SRAM macro with a BIST port (the IHP SG13G2 1P macro with
// bit mask and BIST port): one-cycle read, per-bit write mask, A_BIST_EN selects the BIST port and
// its clock. Random initial content, checks of the datasheet's usage rules, access counters, and
// functional-fault injection by task call (stuck-at, transition, address decoder, coupling).
module vc_sram_model #(
    parameter int unsigned WORDS = 1024,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     A_CLK,
    input  logic                     A_MEN,
    input  logic                     A_WEN,
    input  logic                     A_REN,
    input  logic [$clog2(WORDS)-1:0] A_ADDR,
    input  logic [        WIDTH-1:0] A_DIN,
    input  logic                     A_DLY,
    output logic [        WIDTH-1:0] A_DOUT,
    input  logic [        WIDTH-1:0] A_BM,
    input  logic                     A_BIST_CLK,
    input  logic                     A_BIST_EN,
    input  logic                     A_BIST_MEN,
    input  logic                     A_BIST_WEN,
    input  logic                     A_BIST_REN,
    input  logic [$clog2(WORDS)-1:0] A_BIST_ADDR,
    input  logic [        WIDTH-1:0] A_BIST_DIN,
    input  logic [        WIDTH-1:0] A_BIST_BM
);

  // ---------------------------------------------------------------------------------------------
  // API (functions, reached hierarchically: <block>.u_sram.u_model.<name>)
  //   content      fill(value)  randomize_content()  peek(addr)  poke(addr, value)
  //                peek returns the cells as they stand (faults applied, no read through the
  //                decoder); poke sets a word directly, then stuck-at and state coupling apply
  //   faults       clear_faults()
  //                inject_stuck_at(addr, bit, value)
  //                inject_transition(addr, bit, rising)  rising=1: the cell cannot go 0->1,
  //                                                      rising=0: it cannot go 1->0
  //                inject_af_no_access(addr, float_value)  the address reaches no cell; a read
  //                                                        returns float_value
  //                inject_af_wrong_cell(addr, cell_addr)   the address reaches cell_addr only
  //                inject_af_multiple(addr, extra_addr, wired_and)  the address reaches its own
  //                                 word and extra_addr; a read returns their AND (or OR)
  //                inject_cf_inversion(agg_addr, agg_bit, rising, vic_addr, vic_bit)
  //                inject_cf_idempotent(agg_addr, agg_bit, rising, vic_addr, vic_bit, value)
  //                       an aggressor transition (rising: 0->1) inverts / forces the victim
  //                inject_cf_state(agg_addr, agg_bit, agg_state, vic_addr, vic_bit, value)
  //                       while the aggressor holds agg_state the victim is forced to value
  //                inject_retention(addr, bit, decay_value, hold_cycles)  the cell falls to
  //                       decay_value once more than hold_cycles clock cycles pass after it was
  //                       last written (cycles of the clock the macro is using)
  //                inject_stuck_mask(bit, value)  write-mask bit stuck (both ports)
  //                fault_count()
  //   counters     bist_reads bist_writes func_reads func_writes clock_cycles
  //                protocol_errors (each also printed as a FAIL line while report_protocol = 1)
  //   output       A_DOUT holds the last read word (unknown, here random, before the first read)
  //   rules        A_DLY tied to 1 at every access; no access on either port at the last edge
  //                before and the first edge after A_BIST_EN changes (both MEN low, as the
  //                datasheet asks); addresses below WORDS. Checked from the first edge with
  //                both ports idle and A_BIST_EN low (power-up values are not judged)
  // ---------------------------------------------------------------------------------------------
  // Fault semantics. A write computes the masked word (mask after any stuck mask bit), then a
  // transition fault keeps its cell at the old value, a stuck-at cell keeps its value, and the
  // word is stored. Each aggressor bit whose stored value changed then acts on its victims (an
  // intra-word victim is acted on after its own write), stuck-at is applied again and every state
  // coupling is re-evaluated. Effects do not chain: a victim's change triggers no further fault.
  // Address-decoder faults map the address to the cells it reaches, for reads and writes alike.
  // ---------------------------------------------------------------------------------------------

  localparam int unsigned ADDR_W = $clog2(WORDS);

  typedef enum int {
    FAULT_STUCK_AT,
    FAULT_TRANSITION,
    FAULT_AF_NO_ACCESS,
    FAULT_AF_WRONG_CELL,
    FAULT_AF_MULTIPLE,
    FAULT_CF_INVERSION,
    FAULT_CF_IDEMPOTENT,
    FAULT_CF_STATE,
    FAULT_RETENTION,
    FAULT_STUCK_MASK
  } fault_kind_e;

  typedef struct {
    fault_kind_e      kind;
    int unsigned      addr;
    int unsigned      bit_index;
    logic             value;
    logic             rising;
    int unsigned      other_addr;
    int unsigned      other_bit;
    logic             wired_and;
    logic [WIDTH-1:0] float_value;
    longint unsigned  hold_cycles;
    longint unsigned  last_write;
  } fault_t;

  logic            [WIDTH-1:0] mem                    [WORDS];
  logic            [WIDTH-1:0] dout_q;
  fault_t                      faults                 [    $];

  longint unsigned             bist_reads = 0;
  longint unsigned             bist_writes = 0;
  longint unsigned             func_reads = 0;
  longint unsigned             func_writes = 0;
  longint unsigned             clock_cycles = 0;
  longint unsigned             protocol_errors = 0;
  bit                          report_protocol = 1'b1;
  bit                          rules_armed = 1'b0;

  assign A_DOUT = dout_q;

  // ---------------------------------------------------------------------------------------------
  // Content
  // ---------------------------------------------------------------------------------------------
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] value = '0;
    for (int unsigned chunk = 0; chunk < WIDTH; chunk += 32) value = {value[WIDTH-1:0], $urandom()};
    return value[WIDTH-1:0];
  endfunction

  function automatic void randomize_content();
    for (int unsigned word = 0; word < WORDS; word++) mem[word] = random_word();
    apply_static_faults();
  endfunction

  function automatic void fill(input logic [WIDTH-1:0] value);
    for (int unsigned word = 0; word < WORDS; word++) mem[word] = value;
    apply_static_faults();
  endfunction

  function automatic logic [WIDTH-1:0] peek(input int unsigned addr);
    if (addr >= WORDS) return '0;
    return mem[addr];
  endfunction

  function automatic void poke(input int unsigned addr, input logic [WIDTH-1:0] value);
    if (addr >= WORDS) return;
    mem[addr] = value;
    for (int index = 0; index < faults.size(); index++) begin
      if (faults[index].kind == FAULT_RETENTION && faults[index].addr == addr)
        faults[index].last_write = clock_cycles;
    end
    apply_static_faults();
  endfunction

  initial randomize_content();

  // ---------------------------------------------------------------------------------------------
  // Fault injection
  // ---------------------------------------------------------------------------------------------
  function automatic fault_t new_fault(input fault_kind_e kind, input int unsigned addr,
                                       input int unsigned bit_index);
    fault_t fault;
    fault.kind        = kind;
    fault.addr        = addr;
    fault.bit_index   = bit_index;
    fault.value       = 1'b0;
    fault.rising      = 1'b0;
    fault.other_addr  = 0;
    fault.other_bit   = 0;
    fault.wired_and   = 1'b0;
    fault.float_value = '0;
    fault.hold_cycles = 0;
    fault.last_write  = clock_cycles;
    return fault;
  endfunction

  function automatic void add_fault(input fault_t fault);
    if (fault.addr >= WORDS || fault.other_addr >= WORDS || fault.bit_index >= WIDTH ||
        fault.other_bit >= WIDTH) begin
      $display("FAIL %m: fault injected outside the array (addr %0d/%0d bit %0d/%0d)", fault.addr,
               fault.other_addr, fault.bit_index, fault.other_bit);
      $fatal(1);
    end
    faults.push_back(fault);
    apply_static_faults();
  endfunction

  function automatic void clear_faults();
    faults.delete();
  endfunction

  function automatic int unsigned fault_count();
    return faults.size();
  endfunction

  function automatic void inject_stuck_at(input int unsigned addr, input int unsigned bit_index,
                                          input logic value);
    fault_t fault = new_fault(FAULT_STUCK_AT, addr, bit_index);
    fault.value = value;
    add_fault(fault);
  endfunction

  function automatic void inject_transition(input int unsigned addr, input int unsigned bit_index,
                                            input logic rising);
    fault_t fault = new_fault(FAULT_TRANSITION, addr, bit_index);
    fault.rising = rising;
    add_fault(fault);
  endfunction

  function automatic void inject_af_no_access(input int unsigned addr,
                                              input logic [WIDTH-1:0] float_value);
    fault_t fault = new_fault(FAULT_AF_NO_ACCESS, addr, 0);
    fault.float_value = float_value;
    add_fault(fault);
  endfunction

  function automatic void inject_af_wrong_cell(input int unsigned addr,
                                               input int unsigned cell_addr);
    fault_t fault = new_fault(FAULT_AF_WRONG_CELL, addr, 0);
    fault.other_addr = cell_addr;
    add_fault(fault);
  endfunction

  function automatic void inject_af_multiple(input int unsigned addr, input int unsigned extra_addr,
                                             input logic wired_and);
    fault_t fault = new_fault(FAULT_AF_MULTIPLE, addr, 0);
    fault.other_addr = extra_addr;
    fault.wired_and  = wired_and;
    add_fault(fault);
  endfunction

  function automatic void inject_cf_inversion(
      input int unsigned agg_addr, input int unsigned agg_bit, input logic rising,
      input int unsigned vic_addr, input int unsigned vic_bit);
    fault_t fault = new_fault(FAULT_CF_INVERSION, agg_addr, agg_bit);
    fault.rising     = rising;
    fault.other_addr = vic_addr;
    fault.other_bit  = vic_bit;
    add_fault(fault);
  endfunction

  function automatic void inject_cf_idempotent(
      input int unsigned agg_addr, input int unsigned agg_bit, input logic rising,
      input int unsigned vic_addr, input int unsigned vic_bit, input logic value);
    fault_t fault = new_fault(FAULT_CF_IDEMPOTENT, agg_addr, agg_bit);
    fault.rising     = rising;
    fault.other_addr = vic_addr;
    fault.other_bit  = vic_bit;
    fault.value      = value;
    add_fault(fault);
  endfunction

  function automatic void inject_cf_state(input int unsigned agg_addr, input int unsigned agg_bit,
                                          input logic agg_state, input int unsigned vic_addr,
                                          input int unsigned vic_bit, input logic value);
    fault_t fault = new_fault(FAULT_CF_STATE, agg_addr, agg_bit);
    fault.rising     = agg_state;
    fault.other_addr = vic_addr;
    fault.other_bit  = vic_bit;
    fault.value      = value;
    add_fault(fault);
  endfunction

  function automatic void inject_retention(input int unsigned addr, input int unsigned bit_index,
                                           input logic decay_value,
                                           input longint unsigned hold_cycles);
    fault_t fault = new_fault(FAULT_RETENTION, addr, bit_index);
    fault.value       = decay_value;
    fault.hold_cycles = hold_cycles;
    add_fault(fault);
  endfunction

  function automatic void inject_stuck_mask(input int unsigned bit_index, input logic value);
    fault_t fault = new_fault(FAULT_STUCK_MASK, 0, bit_index);
    fault.value = value;
    add_fault(fault);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Fault behaviour
  // ---------------------------------------------------------------------------------------------
  // Stuck-at cells, then state coupling: the conditions that hold whatever was written.
  function automatic void apply_static_faults();
    for (int index = 0; index < faults.size(); index++) begin
      if (faults[index].kind == FAULT_STUCK_AT)
        mem[faults[index].addr][faults[index].bit_index] = faults[index].value;
    end
    for (int index = 0; index < faults.size(); index++) begin
      if (faults[index].kind == FAULT_CF_STATE &&
          mem[faults[index].addr][faults[index].bit_index] == faults[index].rising)
        mem[faults[index].other_addr][faults[index].other_bit] = faults[index].value;
    end
    for (int index = 0; index < faults.size(); index++) begin
      if (faults[index].kind == FAULT_STUCK_AT)
        mem[faults[index].addr][faults[index].bit_index] = faults[index].value;
    end
  endfunction

  // The cells an address reaches, after address-decoder faults.
  function automatic void decode(input int unsigned addr, output int unsigned cells[$],
                                 output logic no_access, output logic [WIDTH-1:0] float_value,
                                 output logic wired_and);
    cells.delete();
    no_access   = 1'b0;
    float_value = '0;
    wired_and   = 1'b0;
    cells.push_back(addr);
    for (int index = 0; index < faults.size(); index++) begin
      if (faults[index].addr == addr) begin
        case (faults[index].kind)
          FAULT_AF_NO_ACCESS: begin
            cells.delete();
            no_access   = 1'b1;
            float_value = faults[index].float_value;
          end
          FAULT_AF_WRONG_CELL: begin
            cells.delete();
            cells.push_back(faults[index].other_addr);
          end
          FAULT_AF_MULTIPLE: begin
            cells.push_back(faults[index].other_addr);
            wired_and = faults[index].wired_and;
          end
          default: ;
        endcase
      end
    end
    if (no_access) cells.delete();
  endfunction

  function automatic logic [WIDTH-1:0] effective_mask(input logic [WIDTH-1:0] mask);
    logic [WIDTH-1:0] result = mask;
    for (int index = 0; index < faults.size(); index++) begin
      if (faults[index].kind == FAULT_STUCK_MASK)
        result[faults[index].bit_index] = faults[index].value;
    end
    return result;
  endfunction

  function automatic void write_word(input int unsigned addr, input logic [WIDTH-1:0] din,
                                     input logic [WIDTH-1:0] mask);
    int unsigned             cells       [$];
    logic                    no_access;
    logic        [WIDTH-1:0] float_value;
    logic                    wired_and;
    logic        [WIDTH-1:0] mask_used;
    decode(addr, cells, no_access, float_value, wired_and);
    mask_used = effective_mask(mask);
    foreach (cells[cell_index]) begin
      int unsigned             word = cells[cell_index];
      logic        [WIDTH-1:0] old_value = mem[word];
      logic        [WIDTH-1:0] new_value = (old_value & ~mask_used) | (din & mask_used);
      for (int index = 0; index < faults.size(); index++) begin
        if (faults[index].addr == word) begin
          int unsigned bit_index = faults[index].bit_index;
          if (faults[index].kind == FAULT_TRANSITION && faults[index].rising &&
              old_value[bit_index] == 1'b0)
            new_value[bit_index] = 1'b0;
          if (faults[index].kind == FAULT_TRANSITION && !faults[index].rising &&
              old_value[bit_index] == 1'b1)
            new_value[bit_index] = 1'b1;
          if (faults[index].kind == FAULT_STUCK_AT) new_value[bit_index] = faults[index].value;
          if (faults[index].kind == FAULT_RETENTION && mask_used[bit_index])
            faults[index].last_write = clock_cycles;
        end
      end
      mem[word] = new_value;
      for (int index = 0; index < faults.size(); index++) begin
        if (faults[index].addr == word &&
            old_value[faults[index].bit_index] != new_value[faults[index].bit_index] &&
            new_value[faults[index].bit_index] == faults[index].rising) begin
          if (faults[index].kind == FAULT_CF_INVERSION)
            mem[faults[index].other_addr][faults[index].other_bit] =
                ~mem[faults[index].other_addr][faults[index].other_bit];
          if (faults[index].kind == FAULT_CF_IDEMPOTENT)
            mem[faults[index].other_addr][faults[index].other_bit] = faults[index].value;
        end
      end
    end
    apply_static_faults();
  endfunction

  function automatic logic [WIDTH-1:0] read_word(input int unsigned addr);
    int unsigned             cells       [$];
    logic                    no_access;
    logic        [WIDTH-1:0] float_value;
    logic                    wired_and;
    logic        [WIDTH-1:0] value;
    decode(addr, cells, no_access, float_value, wired_and);
    if (no_access) return float_value;
    value = mem[cells[0]];
    for (int cell_index = 1; cell_index < cells.size(); cell_index++) begin
      value = wired_and ? (value & mem[cells[cell_index]]) : (value | mem[cells[cell_index]]);
    end
    return value;
  endfunction

  // A retention cell decays at the first clock edge after its hold time has passed.
  function automatic void clock_tick();
    clock_cycles++;
    for (int index = 0; index < faults.size(); index++) begin
      if (faults[index].kind == FAULT_RETENTION &&
          clock_cycles - faults[index].last_write > faults[index].hold_cycles)
        mem[faults[index].addr][faults[index].bit_index] = faults[index].value;
    end
  endfunction

  function automatic void protocol_error(input string reason);
    if (!rules_armed) return;
    protocol_errors++;
    if (report_protocol) $display("FAIL %m: SRAM usage rule broken at %0t: %s", $time, reason);
  endfunction

  // One access on the selected port, at the rising edge of its clock.
  function automatic void access (input logic bist_port, input logic men, input logic wen,
                                  input logic ren, input logic [ADDR_W-1:0] addr,
                                  input logic [WIDTH-1:0] din, input logic [WIDTH-1:0] mask);
    clock_tick();
    if (men !== 1'b1 || (wen !== 1'b1 && ren !== 1'b1)) return;
    if (A_DLY !== 1'b1) protocol_error("A_DLY not tied to 1 at an access");
    if (int'(addr) >= int'(WORDS)) begin
      protocol_error($sformatf("address %0d at or above WORDS", addr));
      return;
    end
    if (wen === 1'b1) begin
      write_word(int'(addr), din, mask);
      if (bist_port) bist_writes++;
      else func_writes++;
      // Write-through: the output shows the word as written.
      if (ren === 1'b1) dout_q <= read_word(int'(addr));
    end else begin
      dout_q <= read_word(int'(addr));
      if (bist_port) bist_reads++;
      else func_reads++;
    end
  endfunction

  // The macro muxes its clock and port with A_BIST_EN, as the vendor's behavioural model does; the
  // datasheet's idle edges around a change of A_BIST_EN keep a switch from acting as an access.
  logic active_clk;
  logic en_prev;
  logic en_known = 1'b0;
  logic any_men_prev;
  assign active_clk = (A_BIST_EN === 1'b1) ? A_BIST_CLK : A_CLK;

  always @(posedge active_clk) begin
    logic any_men;
    // Usage rule: the last edge with the old A_BIST_EN and the first edge with the new one carry
    // no enabled access on either port.
    any_men = (A_MEN === 1'b1) || (A_BIST_MEN === 1'b1);
    // Checked from the first edge with both ports idle and the functional port selected: before
    // the chip's first reset the inputs hold whatever the flops powered up with.
    if (rules_armed && en_known && A_BIST_EN !== en_prev && (any_men || any_men_prev))
      protocol_error($sformatf(
                     "memory enabled at the edge before or after A_BIST_EN changed (%b to %b; MEN %b, BIST MEN %b, enabled at the edge before %b)",
                     en_prev,
                     A_BIST_EN,
                     A_MEN,
                     A_BIST_MEN,
                     any_men_prev
                     ));
    en_prev      = A_BIST_EN;
    any_men_prev = any_men;
    en_known     = 1'b1;
    if (!rules_armed && A_BIST_EN === 1'b0 && !any_men) rules_armed = 1'b1;
    if (A_BIST_EN === 1'b1)
      access (1'b1, A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN, A_BIST_BM);
    else access (1'b0, A_MEN, A_WEN, A_REN, A_ADDR, A_DIN, A_BM);
  end

endmodule
