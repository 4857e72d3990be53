module qh_wstore_bank
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // weight read and sos boundary, bank choice in stage 1
    input  logic  req,
    input  logic  sos,
    input  logic  slot_hit,
    input  slot_t slot,
    output logic  boundary,
    output logic  s1_projected,
    output logic  s1_bank,

    // active slot table
    input logic [NumSlots-1:0] mapped,
    input gen_t [NumSlots-1:0] gen,
    input logic [NumSlots-1:0] remap,

    // projector commit
    input  logic  commit_req,
    input  slot_t commit_slot,
    input  gen_t  commit_gen,
    input  logic  commit_quiescent,
    input  logic  solve_remapped,
    output logic  commit_pending,
    output slot_t commit_pending_slot,
    output logic  commit_done,
    output logic  commit_applied,
    output logic  commit_discarded,

    // stale slots
    input  logic [NumSlots-1:0] revert,
    output logic [NumSlots-1:0] revert_pending,

    // latched bank bits
    output logic [NumSlots-1:0] use_projected,
    output logic [NumSlots-1:0] active_bank,

    // bank shift words
    input  logic              bshift_wr,
    input  slot_t             bshift_slot,
    input  shift_word_t       bshift_data,
    input  slot_t             read_shift_slot,
    output shift_word_t       read_shift,
    input  logic        [5:0] host_shift_index,
    output shift_word_t       host_shift
);

  localparam int unsigned BankShiftWords = 2 * NumSlots;

  typedef struct packed {
    slot_t slot;
    gen_t  gen;
    logic  quiescent;
  } commit_t;

  logic commit_valid;
  commit_t commit;
  logic [NumSlots-1:0] use_remapped;
  logic [NumSlots-1:0] use_committed;
  logic [NumSlots-1:0] use_next;
  logic [NumSlots-1:0] bank_next;
  logic commit_match;
  logic commit_take;
  logic read_projected;
  logic read_bank;
  shift_word_t bank_shift[BankShiftWords];

  assign boundary = req && sos;

  // remap, then commit, then revert
  // The generation compare alone would pass a slot remapped a multiple of 256
  // times, so any remap since the close also discards the commit.
  assign commit_match = commit_valid && gen[commit.slot] == commit.gen && !remap[commit.slot]
      && !solve_remapped;
  assign use_remapped = use_projected & ~remap;

  always_comb begin
    use_committed = use_remapped;
    bank_next = active_bank;
    if (commit_match) begin
      use_committed[commit.slot] = !commit.quiescent;
      if (!commit.quiescent) begin
        bank_next[commit.slot] = !active_bank[commit.slot];
      end
    end
  end

  assign use_next = use_committed & ~revert_pending;

  // the sos beat already reads with the new bits
  always_comb begin
    if (boundary) begin
      read_projected = slot_hit && mapped[slot] && use_next[slot];
      read_bank = bank_next[slot];
    end else begin
      read_projected = slot_hit && mapped[slot] && use_projected[slot];
      read_bank = active_bank[slot];
    end
  end

  // stage 1 of the choice is registered here, not in qh_wstore_read, so that no input
  // reaches an output through the generation compare and the slot select
  always_ff @(posedge clk) begin
    if (req) begin
      s1_projected <= read_projected;
      s1_bank <= read_bank;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      use_projected <= '0;
      active_bank   <= '0;
    end else if (boundary) begin
      use_projected <= use_next;
      active_bank   <= bank_next;
    end
  end

  // a pending commit and reverts are taken at the first boundary after the request
  assign commit_take = commit_req && !commit_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_valid   <= 1'b0;
      revert_pending <= '0;
    end else begin
      if (commit_take) begin
        commit_valid <= 1'b1;
      end else if (boundary) begin
        commit_valid <= 1'b0;
      end
      revert_pending <= (boundary ? '0 : revert_pending) | revert;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_take) begin
      commit.slot <= commit_slot;
      commit.gen <= commit_gen;
      commit.quiescent <= commit_quiescent;
    end
  end

  assign commit_pending = commit_valid;
  assign commit_pending_slot = commit.slot;

  // commit outcome a cycle later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_done <= 1'b0;
      commit_applied <= 1'b0;
      commit_discarded <= 1'b0;
    end else begin
      commit_done <= boundary && commit_valid;
      commit_applied <= boundary && commit_match;
      commit_discarded <= boundary && commit_valid && !commit_match;
    end
  end

  // bank shift words
  always_ff @(posedge clk) begin
    if (bshift_wr) begin
      bank_shift[{!active_bank[bshift_slot], bshift_slot}] <= bshift_data;
    end
  end

  assign read_shift = bank_shift[{s1_bank, read_shift_slot}];
  assign host_shift = bank_shift[host_shift_index];

endmodule
