module qh_commit_model_checker
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 boundary,
    input gen_t  [NumSlots-1:0] gen,
    input logic                 commit_req,
    input slot_t                commit_slot,
    input gen_t                 commit_gen,
    input logic                 commit_quiescent,
    input logic  [NumSlots-1:0] remap,
    input logic                 solve_remapped,

    output logic  expected_valid,
    output slot_t expected_slot,
    output logic  expected_quiescent,
    output logic  expected_match
);

  gen_t expected_gen;

  // taken when none is pending, decided at the next boundary, and void after
  // any remap of the slot since its close
  assign expected_match = expected_valid && gen[expected_slot] == expected_gen
      && !remap[expected_slot] && !solve_remapped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_valid <= 1'b0;
    end else if (commit_req && !expected_valid) begin
      expected_valid <= 1'b1;
    end else if (boundary) begin
      expected_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_req && !expected_valid) begin
      expected_slot <= commit_slot;
      expected_gen <= commit_gen;
      expected_quiescent <= commit_quiescent;
    end
  end

endmodule
