module qh_wstore_bank_formal
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic  req,
    input logic  sos,
    input logic  slot_hit,
    input slot_t slot,

    input logic [NumSlots-1:0] mapped,
    input gen_t [NumSlots-1:0] gen,
    input logic [NumSlots-1:0] remap,

    input logic  commit_req,
    input slot_t commit_slot,
    input gen_t  commit_gen,
    input logic  commit_quiescent,
    input logic  solve_remapped,

    input logic [NumSlots-1:0] revert,

    input logic              bshift_wr,
    input slot_t             bshift_slot,
    input shift_word_t       bshift_data,
    input slot_t             read_shift_slot,
    input logic        [5:0] host_shift_index
);

  logic boundary;
  logic s1_projected;
  logic s1_bank;
  logic commit_pending;
  slot_t commit_pending_slot;
  logic commit_done;
  logic commit_applied;
  logic commit_discarded;
  logic [NumSlots-1:0] revert_pending;
  logic [NumSlots-1:0] use_projected;
  logic [NumSlots-1:0] active_bank;
  shift_word_t read_shift;
  shift_word_t host_shift;

  qh_wstore_bank u_bank (
      .clk                (clk),
      .rst_n              (rst_n),
      .req                (req),
      .sos                (sos),
      .slot_hit           (slot_hit),
      .slot               (slot),
      .boundary           (boundary),
      .s1_projected       (s1_projected),
      .s1_bank            (s1_bank),
      .mapped             (mapped),
      .gen                (gen),
      .remap              (remap),
      .commit_req         (commit_req),
      .commit_slot        (commit_slot),
      .commit_gen         (commit_gen),
      .commit_quiescent   (commit_quiescent),
      .solve_remapped     (solve_remapped),
      .commit_pending     (commit_pending),
      .commit_pending_slot(commit_pending_slot),
      .commit_done        (commit_done),
      .commit_applied     (commit_applied),
      .commit_discarded   (commit_discarded),
      .revert             (revert),
      .revert_pending     (revert_pending),
      .use_projected      (use_projected),
      .active_bank        (active_bank),
      .bshift_wr          (bshift_wr),
      .bshift_slot        (bshift_slot),
      .bshift_data        (bshift_data),
      .read_shift_slot    (read_shift_slot),
      .read_shift         (read_shift),
      .host_shift_index   (host_shift_index),
      .host_shift         (host_shift)
  );

  // reset in the first cycle
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // the projector requests a commit only when none is pending
  always_comb begin
    if (rst_n && commit_req) assume (!commit_pending);
  end

  // reference commit: one model for simulation and proof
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

  // previous cycle
  logic past_valid;
  logic past_boundary;
  logic past_match;
  slot_t past_slot;
  logic past_quiescent;
  logic past_commit_valid;
  logic [NumSlots-1:0] past_use;
  logic [NumSlots-1:0] past_bank;

  always_ff @(posedge clk) begin
    past_valid <= started && rst_n;
    past_boundary <= boundary;
    past_match <= expected_match;
    past_slot <= expected_slot;
    past_quiescent <= expected_quiescent;
    past_commit_valid <= expected_valid;
    past_use <= use_projected;
    past_bank <= active_bank;
  end

  // bank bits move only at a boundary
  always_comb begin
    if (past_valid && rst_n && !past_boundary) begin
      a_bank_stable : assert (active_bank == past_bank);
      a_use_stable : assert (use_projected == past_use);
    end
  end

  // a bank flips, or a slot turns projected, only under a commit of matching generation
  for (genvar index = 0; index < NumSlots; index++) begin : g_slot
    always_comb begin
      if (past_valid && rst_n &&
          (active_bank[index] != past_bank[index] || (use_projected[index] && !past_use[index]))) begin
        a_commit_match :
        assert (past_boundary && past_match && past_slot == slot_t'(index) && !past_quiescent);
      end
    end
  end

  // a matching commit is applied, any other is discarded
  always_comb begin
    if (past_valid && rst_n) begin
      a_applied : assert (commit_applied == (past_boundary && past_match));
      a_discarded :
      assert (commit_discarded == (past_boundary && past_commit_valid && !past_match));
      if (past_boundary && past_match && !past_quiescent) begin
        a_flip : assert (active_bank[past_slot] != past_bank[past_slot]);
      end
    end
  end

  always_comb begin
    if (started && rst_n) begin
      a_pending : assert (commit_pending == expected_valid);
    end
  end

  // one bank per slot for a whole spectrum, seen on the stage 1 choice
  slot_t watched;
  logic  watched_read;
  logic  s1_watched_read;
  logic  s1_boundary;
  logic  spectrum_open;
  logic  spectrum_bank;
  assign watched_read = req && slot == watched;

  // any slot, chosen by the solver and then held
  always_ff @(posedge clk) watched <= watched;

  always_ff @(posedge clk) begin
    s1_watched_read <= started && rst_n && watched_read;
    s1_boundary <= started && rst_n && boundary;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spectrum_open <= 1'b0;
    end else if (s1_boundary) begin
      spectrum_open <= s1_watched_read;
    end else if (s1_watched_read) begin
      spectrum_open <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_watched_read && (s1_boundary || !spectrum_open)) begin
      spectrum_bank <= s1_bank;
    end
  end

  always_comb begin
    if (started && rst_n && spectrum_open && s1_watched_read && !s1_boundary) begin
      a_one_bank : assert (s1_bank == spectrum_bank);
    end
  end

  always_comb begin
    if (started && rst_n) begin
      c_commit : cover (commit_applied && !past_quiescent);
    end
  end

endmodule
