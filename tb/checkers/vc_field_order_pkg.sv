`timescale 1ns / 1ps
// The order rule of the field crossing, shared by its bound checker and the top-level scoreboard:
// the values the crossing may still show on sys_fields, oldest first, and the match of each new
// sys_fields value against them (specification, System-clock crossings).
package vc_field_order_pkg;

  // The queue holds the values noted since the last word shown: it grows by the TCK to sys_clk
  // ratio times the crossing latency, or by the TCK edges of a sys_clk stop, a few hundred
  // entries at most in the benches. This many means the check cannot go on within its memory.
  localparam int unsigned PENDING_LIMIT = 1 << 20;

  // The head is the value the last sys_fields change matched (the reset value after POR); after
  // it, in order, the values the source could have loaded since and the reset value at each
  // TRST*. The destination shows them in that order: the hold register changes only between
  // transfers or to the reset value at TRST*, a candidate taken before TRST* is shown before the
  // reset value or dropped, and a request in flight at TRST* is shown with the hold register's
  // value after it. So a new sys_fields value must match an entry from the head on; the earliest
  // match becomes the head, as it leaves the most entries for the values shown after it.
  class vc_field_order #(
      int unsigned WIDTH = 64
  );
    typedef struct {
      logic [WIDTH-1:0] value;
      realtime          noted_ns;
      bit               from_reset;
    } entry_t;

    entry_t      pending    [$];
    int unsigned pending_max     = 0;

    // POR: no word from before it can cross, the queue starts at the reset value.
    function bit restart(input logic [WIDTH-1:0] reset_value, input realtime now_ns);
      pending.delete();
      return note(reset_value, 1'b1, now_ns);
    endfunction

    // A value the source may load, or the reset value its hold register takes at TRST*. Returns
    // 0 when the queue is full: the caller stops the run, the check cannot go on.
    function bit note(input logic [WIDTH-1:0] value, input bit from_reset, input realtime now_ns);
      entry_t entry;
      if (pending.size() > 0 && pending[$].value === value) begin
        if (from_reset) pending[$].from_reset = 1'b1;
        return 1'b1;
      end
      if (pending.size() >= PENDING_LIMIT) return 1'b0;
      entry.value = value;
      entry.noted_ns = now_ns;
      entry.from_reset = from_reset;
      pending.push_back(entry);
      if (pending.size() > pending_max) pending_max = pending.size();
      return 1'b1;
    endfunction

    function logic [WIDTH-1:0] last_shown();
      return pending[0].value;
    endfunction

    // Takes value, shown at shown_ns, as the next sys_fields value: 1 if it matches an entry from
    // the head on. A word other than the reset value comes with its acknowledge, after which the
    // source loads its next word at a rising TCK edge after shown_ns, once the acknowledge has
    // passed its synchronizer: from then on only the value held at shown_ns, later values and
    // TRST* resets can show. The reset value can come from the source-reset path with a request
    // still pending, which may show a word loaded before it, so it prunes nothing.
    function bit take(input logic [WIDTH-1:0] value, input realtime shown_ns,
                      input bit acknowledged);
      entry_t kept[$];
      int held_at_shown;
      held_at_shown = -1;
      foreach (pending[index]) if (pending[index].noted_ns < shown_ns) held_at_shown = index;
      for (int match = 0; match < pending.size(); match++) begin
        if (pending[match].value === value) begin
          kept.push_back(pending[match]);
          for (int index = match + 1; index < pending.size(); index++) begin
            if (!acknowledged || pending[index].from_reset || pending[index].noted_ns >= shown_ns
                || index == held_at_shown)
              kept.push_back(pending[index]);
          end
          pending = kept;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction
  endclass

endpackage
