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

  // Rank order
  // Entry j goes before entry i when its class is higher, or when the classes
  // match and j is older. The classes and the age order settle early in the
  // cycle while the candidates come late, so we fold the classes into the
  // order here and leave one oldest-of-set step after the candidates.
  logic [N-1:0][  1:0] rank;
  logic [N-1:0][N-1:0] ahead;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      rank[i] = aged_i[i] ? CLASS_AGED : (preferred_i[i] ? CLASS_PREFERRED : CLASS_PLAIN);
    end
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        ahead[i][j] = (rank[j] > rank[i]) || ((rank[j] == rank[i]) && older_i[i][j]);
      end
    end
  end

  // Grant
  always_comb begin
    for (int i = 0; i < N; i++) begin
      grant_o[i] = candidate_i[i] && !(|(ahead[i] & candidate_i));
    end
  end

  // Class of the winner
  always_comb begin
    if (|(candidate_i & aged_i)) begin
      grant_class_o = CLASS_AGED;
    end else if (|(candidate_i & preferred_i)) begin
      grant_class_o = CLASS_PREFERRED;
    end else begin
      grant_class_o = CLASS_PLAIN;
    end
  end

  assign grant_valid_o = |candidate_i;

endmodule
