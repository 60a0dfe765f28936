// Oldest candidate of one queue, aged entries first, then preferred ones
module mch_sched_pick #(
    parameter int N = 32
) (
    input  logic [N-1:0]        candidate_i,
    input  logic [N-1:0]        aged_i,
    input  logic [N-1:0]        preferred_i,
    input  logic [N-1:0][N-1:0] older_i,
    output logic [N-1:0]        grant_o,
    output logic                grant_valid_o,
    output logic [  1:0]        grant_class_o
);

  localparam logic [1:0] CLASS_PLAIN = 2'd0;
  localparam logic [1:0] CLASS_PREFERRED = 2'd1;
  localparam logic [1:0] CLASS_AGED = 2'd2;

  // An entry is the oldest of a set when no older entry is in it
  function automatic logic [N-1:0] oldest(logic [N-1:0] set, logic [N-1:0][N-1:0] older);
    logic [N-1:0] result;
    for (int i = 0; i < N; i++) begin
      result[i] = set[i] && !(|(older[i] & set));
    end
    return result;
  endfunction

  logic [N-1:0] aged_set;
  logic [N-1:0] preferred_set;
  logic [N-1:0] aged_grant;
  logic [N-1:0] preferred_grant;
  logic [N-1:0] plain_grant;

  assign aged_set        = candidate_i & aged_i;
  assign preferred_set   = candidate_i & preferred_i;
  assign aged_grant      = oldest(aged_set, older_i);
  assign preferred_grant = oldest(preferred_set, older_i);
  assign plain_grant     = oldest(candidate_i, older_i);

  always_comb begin
    if (|aged_set) begin
      grant_o       = aged_grant;
      grant_class_o = CLASS_AGED;
    end else if (|preferred_set) begin
      grant_o       = preferred_grant;
      grant_class_o = CLASS_PREFERRED;
    end else begin
      grant_o       = plain_grant;
      grant_class_o = CLASS_PLAIN;
    end
  end

  assign grant_valid_o = |candidate_i;

endmodule
