module qh_formal_props_checker
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                boundary,
    input gen_t [NumSlots-1:0] gen,
    input logic [NumSlots-1:0] remap,

    input logic  commit_req,
    input slot_t commit_slot,
    input gen_t  commit_gen,
    input logic  commit_quiescent,
    input logic  solve_remapped,
    input logic  commit_pending,
    input logic  commit_applied,
    input logic  commit_discarded,

    input logic [NumSlots-1:0] use_projected,
    input logic [NumSlots-1:0] active_bank
);

  // reference commit, one model for simulation and proof
  logic  expected_valid;
  slot_t expected_slot;
  logic  expected_quiescent;
  logic  expected_match;

  qh_commit_model_checker u_model (
      .clk               (clk),
      .rst_n             (rst_n),
      .boundary          (boundary),
      .gen               (gen),
      .commit_req        (commit_req),
      .commit_slot       (commit_slot),
      .commit_gen        (commit_gen),
      .commit_quiescent  (commit_quiescent),
      .remap             (remap),
      .solve_remapped    (solve_remapped),
      .expected_valid    (expected_valid),
      .expected_slot     (expected_slot),
      .expected_quiescent(expected_quiescent),
      .expected_match    (expected_match)
  );

  // previous cycle, held here so that no property mixes sampling regions
  logic past_valid;
  logic past_boundary;
  logic past_valid_commit;
  logic past_match;
  slot_t past_slot;
  logic past_quiescent;
  logic [NumSlots-1:0] past_use;
  logic [NumSlots-1:0] past_bank;

  always_ff @(posedge clk) begin
    past_valid <= rst_n;
    past_boundary <= boundary;
    past_valid_commit <= expected_valid;
    past_match <= expected_match;
    past_slot <= expected_slot;
    past_quiescent <= expected_quiescent;
    past_use <= use_projected;
    past_bank <= active_bank;
  end

  a_commit_pending :
  assert property (@(posedge clk) disable iff (!rst_n) commit_pending == expected_valid);

  a_commit_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
      !past_valid || commit_applied == (past_boundary && past_match));

  a_commit_discarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      !past_valid || commit_discarded == (past_boundary && past_valid_commit && !past_match));

  // a slot changes bank, or turns projected, only under its own matching commit
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
    logic applied;
    assign applied = past_boundary && past_match && !past_quiescent && past_slot == slot_t'(slot);

    a_bank_commit :
    assert property (@(posedge clk) disable iff (!rst_n)
        !past_valid || applied ||
        (active_bank[slot] == past_bank[slot] && !(use_projected[slot] && !past_use[slot])));

    a_bank_flip :
    assert property (@(posedge clk) disable iff (!rst_n)
        !past_valid || !applied || active_bank[slot] != past_bank[slot]);
  end

endmodule

bind qh_wstore_bank qh_formal_props_checker u_formal_props_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .boundary        (boundary),
    .gen             (gen),
    .remap           (remap),
    .commit_req      (commit_req),
    .commit_slot     (commit_slot),
    .commit_gen      (commit_gen),
    .commit_quiescent(commit_quiescent),
    .solve_remapped  (solve_remapped),
    .commit_pending  (commit_pending),
    .commit_applied  (commit_applied),
    .commit_discarded(commit_discarded),
    .use_projected   (use_projected),
    .active_bank     (active_bank)
);
