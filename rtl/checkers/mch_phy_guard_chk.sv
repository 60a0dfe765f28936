// Assertions on the recovery guard's settle after a timing write
module mch_phy_guard_chk
  import mch_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input mch_timing_cfg_t regs_guard_timing_i,
    input logic            regs_guard_retime_i,
    input logic            guard_seq_clear_o,
    input logic            guard_seq_settle_o
);

  localparam longint BURST_CLOCKS = 64'(BEATS_PER_BURST) / 2;

  function automatic longint nck(logic [NCK_W-1:0] value);
    return longint'(value);
  endfunction

  function automatic longint latest(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  // Longest distance that any command asks of a later one, in nCK
  longint longest;

  always_comb begin
    longint write_after;
    write_after = nck(regs_guard_timing_i.t_cwl) + BURST_CLOCKS
                  + latest(nck(regs_guard_timing_i.t_wr),
                           latest(nck(regs_guard_timing_i.t_wtr_s), nck(regs_guard_timing_i.t_wtr_l)));
    longest = latest(nck(regs_guard_timing_i.t_ras), nck(regs_guard_timing_i.t_rc));
    longest = latest(longest, latest(nck(regs_guard_timing_i.t_rcd), nck(regs_guard_timing_i.t_faw)));
    longest = latest(longest, latest(nck(regs_guard_timing_i.t_rrd_s), nck(regs_guard_timing_i.t_rrd_l)));
    longest = latest(longest, latest(nck(regs_guard_timing_i.t_rtp), nck(regs_guard_timing_i.t_rtw)));
    longest = latest(longest, latest(nck(regs_guard_timing_i.t_ccd_s), nck(regs_guard_timing_i.t_ccd_l)));
    longest = latest(longest, latest(nck(regs_guard_timing_i.t_ccd_l_wr), write_after));
    longest = latest(longest, latest(nck(regs_guard_timing_i.t_rp), nck(regs_guard_timing_i.t_rfc)));
    longest = latest(longest, latest(nck(regs_guard_timing_i.t_rfcsb), nck(regs_guard_timing_i.t_refsbrd)));
    longest = latest(longest, latest(nck(regs_guard_timing_i.t_mrd), nck(regs_guard_timing_i.t_mrw)));
  end

  // Cycles since the last timing write's access phase
  longint since_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_write_q <= 0;
    end else if (regs_guard_retime_i) begin
      since_write_q <= 1;
    end else begin
      since_write_q <= since_write_q + 1;
    end
  end

  settle_follows_write :
  assert property (@(posedge clk) disable iff (!rst_n) regs_guard_retime_i |=> guard_seq_settle_o);

  settle_is_not_clear :
  assert property (@(posedge clk) disable iff (!rst_n) guard_seq_settle_o |-> !guard_seq_clear_o);

  // The last command before a write in cycle t is on the DFI by slot 3 of
  // t + 1, and a recovery step decided when the settle ends goes out a cycle
  // later in slot 0. That step must keep the longest new distance.
  settle_covers_longest_distance :
  assert property (@(posedge clk) disable iff (!rst_n)
    $fell(guard_seq_settle_o) |-> 4 * since_write_q >= longest + 3)
  else $error("settle ended %0d cycles after the timing write, longest distance %0d nCK",
              since_write_q, longest);

endmodule

bind mch_phy_guard mch_phy_guard_chk u_chk (.*);
