module qh_sched_close
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // policy settings
    input snap_count_t       clip_limit,
    input snap_count_t       blank_limit,
    input logic        [3:0] stale_limit,
    input solver_cfg_t       solver_cfg,

    // window close from the acm
    input  logic        close_valid,
    input  slot_t       close_slot,
    input  gen_t        close_gen,
    input  snap_count_t close_clip_count,
    input  snap_count_t close_blank_count,
    output logic        close_done,

    // slot table and window state
    input logic     [NumSlots-1:0] mapped,
    input channel_t [NumSlots-1:0] channel,
    input gen_t     [NumSlots-1:0] gen,
    input logic     [NumSlots-1:0] remap,
    input logic     [NumSlots-1:0] closing_short,

    // solve request
    output logic       solve_start,
    output solve_job_t solve_job,
    input  logic       solve_reading,

    // commit outcome
    input logic commit_done,
    input logic commit_applied,

    // policy results
    output logic                    outcome_valid,
    output slot_t                   outcome_slot,
    output outcome_e                outcome,
    output logic                    stale,
    output slot_t                   stale_slot,
    output logic     [NumSlots-1:0] revert,
    output logic                    busy,
    output slot_t                   busy_slot,
    output logic                    solve_remapped,
    output logic     [         3:0] fail_count    [NumSlots],
    output outcome_e                last_outcome  [NumSlots],
    output logic     [NumSlots-1:0] outcome_seen
);

  localparam int unsigned DoneCountWidth = $clog2(NumSlots) + 2;
  localparam logic [3:0] FailMax = 4'hf;

  typedef enum logic [1:0] {
    ReadIdle,
    ReadWaitRise,
    ReadWaitFall,
    ReadFinished
  } read_state_e;

  typedef logic [DoneCountWidth-1:0] done_count_t;

  // close decision
  slot_t    slot;
  outcome_e decision;
  logic     solve_now;

  assign slot = close_slot;

  always_comb begin
    if (!mapped[slot]) begin
      decision = OutcomeUnmapped;
    end else if (close_gen != gen[slot] || closing_short[slot] || remap[slot]) begin
      decision = OutcomeShort;
    end else if (close_clip_count > clip_limit) begin
      decision = OutcomeClipped;
    end else if (close_blank_count > blank_limit) begin
      decision = OutcomeBlanked;
    end else if (busy) begin
      decision = OutcomeOverrun;
    end else begin
      decision = OutcomeSolved;
    end
  end

  assign solve_now = close_valid && decision == OutcomeSolved;

  // solve request and busy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      solve_start <= 1'b0;
      busy        <= 1'b0;
      busy_slot   <= '0;
    end else begin
      solve_start <= solve_now;
      if (solve_now) begin
        busy      <= 1'b1;
        busy_slot <= slot;
      end else if (commit_done) begin
        busy <= 1'b0;
      end
    end
  end

  // Any remap of the solving slot after its close voids the commit, which
  // the weight store cannot tell from the generation after 256 remaps.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      solve_remapped <= 1'b0;
    end else if (solve_now) begin
      solve_remapped <= 1'b0;
    end else if (busy && remap[busy_slot]) begin
      solve_remapped <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (solve_now) begin
      solve_job <= '{
          slot: slot,
          gen: close_gen,
          channel: channel[slot],
          loaded: 1'b1,
          cfg: solver_cfg
      };
    end
  end

  // release after solver readout
  read_state_e read_state;
  done_count_t done_before;
  done_count_t done_after;
  logic        solve_waiting;
  logic        release_solve;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_state <= ReadIdle;
    end else if (solve_now) begin
      read_state <= ReadWaitRise;
    end else begin
      unique case (read_state)
        ReadWaitRise: if (solve_reading) read_state <= ReadWaitFall;
        ReadWaitFall: if (!solve_reading) read_state <= ReadFinished;
        ReadFinished: if (done_before == '0) read_state <= ReadIdle;
        default: ;
      endcase
    end
  end

  // closes are released in order, and those behind a solve wait for it

  assign solve_waiting = read_state != ReadIdle;
  assign release_solve = read_state == ReadFinished && done_before == '0;
  assign close_done    = done_before != '0 || release_solve;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_before <= '0;
      done_after  <= '0;
    end else begin
      if (release_solve) begin
        done_before <= done_after + done_count_t'(close_valid);
        done_after  <= '0;
      end else begin
        done_before <= done_before - done_count_t'(done_before != '0) +
            done_count_t'(close_valid && !solve_now && !solve_waiting);
        done_after <= done_after + done_count_t'(close_valid && solve_waiting);
      end
    end
  end

  // one outcome per close
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outcome_valid <= 1'b0;
      outcome_slot  <= '0;
      outcome       <= OutcomeSolved;
    end else begin
      outcome_valid <= close_valid;
      if (close_valid) begin
        outcome_slot <= slot;
        outcome      <= decision;
      end
    end
  end

  // consecutive failures, where a remap wins over an outcome in the same cycle
  // and an applied commit clears the count before the outcome is added
  logic [NumSlots-1:0] commit_clear;
  logic                raise;
  logic [         3:0] fail_base;
  logic [         3:0] fail_next;
  logic                reach;

  assign commit_clear = (commit_done && commit_applied) ? NumSlots'(1) << busy_slot : '0;
  assign raise = close_valid && decision != OutcomeUnmapped && decision != OutcomeSolved
      && !remap[slot];
  assign fail_base = commit_clear[slot] ? '0 : fail_count[slot];
  assign fail_next = fail_base == FailMax ? FailMax : fail_base + 1'b1;
  assign reach = raise && stale_limit != '0 && fail_next == stale_limit && fail_base != stale_limit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NumSlots; s++) begin
        fail_count[s]   <= '0;
        last_outcome[s] <= OutcomeSolved;
      end
      outcome_seen <= '0;
      stale        <= 1'b0;
      stale_slot   <= '0;
      revert       <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if (remap[s] || commit_clear[s]) begin
          fail_count[s] <= '0;
        end
      end
      if (raise) begin
        fail_count[slot] <= fail_next;
      end
      if (close_valid) begin
        last_outcome[slot] <= decision;
        outcome_seen[slot] <= 1'b1;
      end
      stale  <= reach;
      revert <= reach ? NumSlots'(1) << slot : '0;
      if (reach) begin
        stale_slot <= slot;
      end
    end
  end

endmodule
