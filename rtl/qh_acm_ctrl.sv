module qh_acm_ctrl
  import qh_pkg::*;
#(
    parameter int unsigned AddrWidth = 11
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         handover,
    input  snap_tags_t                   tags,
    output logic                         busy,
    output logic                         load,
    output logic         [ NumSlots-1:0] load_mask,
    input  logic                         next_ready,
    input  slot_t                        next_slot,
    output logic                         swap,
    input  logic                         load_idle,
    input  logic                         stall,
    output logic                         issue_valid,
    output tri_row_idx_t                 issue_row,
    output logic         [AddrWidth-1:0] issue_addr,
    output slot_t                        issue_slot,
    output logic                         issue_write_only,
    input  logic                         commit_valid,
    input  slot_t                        commit_slot,
    input  logic         [ CovWidth-1:0] commit_or,
    input  logic                         pipe_empty,
    output logic                         close_valid,
    output close_info_t                  close_info,
    input  logic                         close_done,
    input  logic                         export_hold,
    input  slot_t                        export_slot,
    output logic         [ NumSlots-1:0] fresh,
    output logic         [ NumSlots-1:0] readable
);

  localparam int unsigned RowShift = $clog2(TriRows - 1);
  localparam tri_row_idx_t LastRow = tri_row_idx_t'(TriRows - 1);
  localparam snap_count_t CountMax = '1;

  typedef logic [AddrWidth-1:0] addr_t;

  typedef enum logic [2:0] {
    StateIdle,
    StateNext,
    StateBegin,
    StateRows,
    StateDrain
  } state_e;

  function automatic slot_t lowest_slot(logic [NumSlots-1:0] mask);
    slot_t result;
    result = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (mask[s]) begin
        result = slot_t'(s);
      end
    end
    return result;
  endfunction

  // a slot has 33 rows, and its base is slot*32 + slot
  function automatic addr_t slot_base(slot_t slot);
    return (addr_t'(slot) << RowShift) + addr_t'(slot);
  endfunction

  function automatic snap_count_t count_up(snap_count_t count, logic step);
    return (step && count != CountMax) ? count + 1'b1 : count;
  endfunction

  // tags as copied at the hand-over, where the blanked bit is left out
  typedef struct packed {
    logic valid;
    logic clipped;
    logic start;
    logic close;
    gen_t gen;
  } held_tag_t;

  state_e state_q;
  logic busy_q;
  held_tag_t [NumSlots-1:0] tags_q;
  logic [NumSlots-1:0] pending_q;

  // lowest pending slot lookahead
  logic next_valid_q;
  logic next_any_q;
  slot_t next_slot_q;
  addr_t next_base_q;
  held_tag_t next_tag;

  // slot being worked on
  slot_t work_slot_q;
  held_tag_t work_tag_q;
  addr_t work_base_q;
  logic work_write_only_q;
  logic work_blanked_q;
  logic closed_first_q;
  tri_row_idx_t row_q;
  addr_t addr_q;

  // per-slot window state
  logic [NumSlots-1:0] fresh_q;
  logic [NumSlots-1:0] readable_q;
  snap_count_t [NumSlots-1:0] snap_count_q;
  snap_count_t [NumSlots-1:0] clip_count_q;
  snap_count_t [NumSlots-1:0] blank_count_q;
  logic [NumSlots-1:0][CovWidth-1:0] mag_or_q;
  gen_t [NumSlots-1:0] gen_q;

  // close in flight
  logic close_valid_q;
  logic close_wait_q;
  slot_t close_slot_q;
  close_info_t close_info_q;
  logic arm_q;
  logic arm_done_q;
  slot_t arm_slot_q;

  logic take;
  logic issue_fire;
  logic last_row;
  logic outstanding;
  logic can_emit;
  logic emit_direct;
  logic emit_armed;
  logic emit;
  slot_t emit_slot;
  logic arm_rows;
  logic arm_blank;
  logic arming;
  logic begin_rows;
  logic drop;
  slot_t begin_slot;
  logic begin_start;
  logic begin_close;
  logic begin_clipped;
  gen_t begin_gen;
  addr_t begin_base;
  logic begin_write_only;
  logic start_only;
  logic work_blanked;
  logic next_blanked;
  logic work_free;
  logic next_free;
  logic work_then_close;
  logic next_then_close;
  logic seamless;
  state_e state_next;

  assign next_tag = tags_q[next_slot_q];

  // Blanked bits are taken live from the half, because the detector may still
  // set them for a few cycles after the hand-over. They are read only where a
  // slot's first row would begin, which comes 8 cycles or more after it.
  assign work_blanked = tags[work_slot_q].blanked;
  assign next_blanked = tags[next_slot_q].blanked;

  assign issue_fire = (state_q == StateRows) && !stall;
  assign last_row = row_q == LastRow;

  // a slot is written again only after its close is released
  assign outstanding = close_valid_q || close_wait_q;
  // the export's hold is bounded by the dma, so a stalled bus cannot stop the pass for long
  assign work_free = !(outstanding && close_slot_q == work_slot_q)
      && !(export_hold && export_slot == work_slot_q)
      && !(arm_q && arm_slot_q == work_slot_q);
  assign next_free = !(outstanding && close_slot_q == next_slot_q)
      && !(export_hold && export_slot == next_slot_q)
      && !(arm_q && arm_slot_q == next_slot_q);
  assign can_emit = !outstanding && !arm_q;

  // the close after a slot's rows waits in the arm register for the last row's
  // magnitude or
  assign work_then_close = work_tag_q.close && !work_tag_q.start && work_tag_q.valid;
  assign next_then_close = next_tag.close && !next_tag.start && next_tag.valid;
  assign arm_rows = issue_fire && last_row && work_then_close;
  assign arm_blank = drop && begin_close && !begin_start;
  assign arming = arm_rows || arm_blank;

  assign seamless = next_valid_q && next_any_q && next_tag.valid
      && !(next_tag.close && next_tag.start) && next_free && next_ready && next_slot == next_slot_q
      && !(next_then_close && (arm_q || arm_rows));

  // pass sequencing
  always_comb begin
    state_next = state_q;
    take = 1'b0;
    emit_direct = 1'b0;
    begin_rows = 1'b0;
    drop = 1'b0;
    begin_slot = work_slot_q;
    begin_start = work_tag_q.start;
    begin_close = work_tag_q.close;
    begin_clipped = work_tag_q.clipped;
    begin_gen = work_tag_q.gen;
    begin_base = work_base_q;
    start_only = 1'b0;

    unique case (state_q)
      StateIdle: begin
        if (handover) begin
          state_next = StateNext;
        end
      end

      StateNext: begin
        if (next_valid_q) begin
          if (!next_any_q) begin
            state_next = StateDrain;
          end else begin
            take = 1'b1;
            state_next = StateBegin;
          end
        end
      end

      StateBegin: begin
        if (work_tag_q.close && work_tag_q.start && !closed_first_q) begin
          // old window's close first
          emit_direct = can_emit;
        end else if (work_tag_q.close && !work_tag_q.start && !work_tag_q.valid) begin
          emit_direct = can_emit;
          if (can_emit) begin
            state_next = StateNext;
          end
        end else if (work_free) begin
          if (!work_tag_q.valid) begin
            start_only = 1'b1;
            state_next = StateNext;
          end else if (next_ready && next_slot == work_slot_q && !(work_then_close && arm_q)) begin
            if (work_blanked) begin
              drop = 1'b1;
              state_next = work_tag_q.start ? StateBegin : StateNext;
            end else begin
              begin_rows = 1'b1;
              state_next = StateRows;
            end
          end
        end
      end

      StateRows: begin
        // the next slot is selected by state alone so that the window state update
        // sees the late free checks only at its enable
        begin_slot = next_slot_q;
        begin_start = next_tag.start;
        begin_close = next_tag.close;
        begin_clipped = next_tag.clipped;
        begin_gen = next_tag.gen;
        begin_base = next_base_q;
        if (issue_fire && last_row) begin
          if (seamless) begin
            take = 1'b1;
            if (next_blanked) begin
              drop = 1'b1;
              state_next = next_tag.start ? StateBegin : StateNext;
            end else begin
              begin_rows = 1'b1;
            end
          end else begin
            state_next = StateNext;
          end
        end
      end

      StateDrain: begin
        if (pipe_empty && load_idle && !arm_q) begin
          state_next = StateIdle;
        end
      end

      default: state_next = StateIdle;
    endcase
  end

  assign begin_write_only = begin_start || fresh_q[begin_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q           <= StateIdle;
      busy_q            <= 1'b0;
      tags_q            <= '0;
      pending_q         <= '0;
      next_valid_q      <= 1'b0;
      next_any_q        <= 1'b0;
      next_slot_q       <= '0;
      next_base_q       <= '0;
      work_slot_q       <= '0;
      work_tag_q        <= '0;
      work_base_q       <= '0;
      work_write_only_q <= 1'b0;
      work_blanked_q    <= 1'b0;
      closed_first_q    <= 1'b0;
      row_q             <= '0;
      addr_q            <= '0;
    end else begin
      state_q <= state_next;

      if (state_q == StateIdle && handover) begin
        busy_q <= 1'b1;
      end else if (state_q == StateDrain && state_next == StateIdle) begin
        busy_q <= 1'b0;
      end

      if (state_q == StateIdle && handover) begin
        for (int s = 0; s < NumSlots; s++) begin
          tags_q[s] <= '{
              valid: tags[s].valid,
              clipped: tags[s].clipped,
              start: tags[s].start,
              close: tags[s].close,
              gen: tags[s].gen
          };
          pending_q[s] <= tags[s].valid || tags[s].start || tags[s].close;
        end
      end else if (take) begin
        pending_q[next_slot_q] <= 1'b0;
      end

      // the encoder sees pending a cycle late, so a take or a new half voids it
      next_valid_q <= !(take || handover);
      next_any_q   <= pending_q != '0;
      next_slot_q  <= lowest_slot(pending_q);
      next_base_q  <= slot_base(lowest_slot(pending_q));

      if (take) begin
        work_slot_q    <= next_slot_q;
        work_tag_q     <= next_tag;
        work_base_q    <= next_base_q;
        closed_first_q <= 1'b0;
      end else if (emit_direct) begin
        closed_first_q <= 1'b1;
      end

      // a blanked start is then taken as a start without a snapshot
      if (drop) begin
        work_tag_q.valid <= 1'b0;
        work_blanked_q   <= 1'b1;
      end else if (take) begin
        work_blanked_q <= 1'b0;
      end

      if (begin_rows) begin
        work_write_only_q <= begin_write_only;
        row_q             <= '0;
        addr_q            <= begin_base;
      end else if (issue_fire) begin
        row_q  <= row_q + 1'b1;
        addr_q <= addr_q + 1'b1;
      end
    end
  end

  // window state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_q       <= '1;
      readable_q    <= '0;
      snap_count_q  <= '0;
      clip_count_q  <= '0;
      blank_count_q <= '0;
      mag_or_q      <= '0;
      gen_q         <= '0;
    end else begin
      if (begin_rows) begin
        fresh_q[begin_slot] <= 1'b0;
        readable_q[begin_slot] <= 1'b0;
        if (begin_write_only) begin
          snap_count_q[begin_slot] <= snap_count_t'(1);
          clip_count_q[begin_slot] <= snap_count_t'(begin_clipped);
        end else begin
          snap_count_q[begin_slot] <= count_up(snap_count_q[begin_slot], 1'b1);
          clip_count_q[begin_slot] <= count_up(clip_count_q[begin_slot], begin_clipped);
        end
        if (begin_start) begin
          gen_q[begin_slot] <= begin_gen;
        end
      end

      if (start_only) begin
        fresh_q[work_slot_q]      <= 1'b1;
        readable_q[work_slot_q]   <= 1'b0;
        snap_count_q[work_slot_q] <= '0;
        clip_count_q[work_slot_q] <= '0;
        mag_or_q[work_slot_q]     <= '0;
        gen_q[work_slot_q]        <= work_tag_q.gen;
      end

      // Blanked count of the window the snapshot would have joined. In
      // StateBegin, where a start without a snapshot is taken, begin_slot is the
      // work slot.
      if (start_only) begin
        blank_count_q[begin_slot] <= snap_count_t'(work_blanked_q);
      end else if (begin_rows && begin_start) begin
        blank_count_q[begin_slot] <= '0;
      end else if (drop && !begin_start) begin
        blank_count_q[begin_slot] <= count_up(blank_count_q[begin_slot], 1'b1);
      end

      if (commit_valid) begin
        mag_or_q[commit_slot] <= commit_or;
      end

      if (emit) begin
        readable_q[emit_slot] <= 1'b1;
      end
    end
  end

  // close emission
  assign emit_armed = arm_q && arm_done_q && !outstanding;
  assign emit = emit_direct || emit_armed;
  assign emit_slot = emit_direct ? work_slot_q : arm_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_valid_q <= 1'b0;
      close_wait_q  <= 1'b0;
      close_slot_q  <= '0;
      close_info_q  <= '0;
      arm_q         <= 1'b0;
      arm_done_q    <= 1'b0;
      arm_slot_q    <= '0;
    end else begin
      close_valid_q <= emit;
      close_wait_q  <= outstanding && !close_done;
      if (emit) begin
        close_slot_q <= emit_slot;
        close_info_q <= '{
            slot: emit_slot,
            gen: gen_q[emit_slot],
            snap_count: snap_count_q[emit_slot],
            clip_count: clip_count_q[emit_slot],
            blank_count: blank_count_q[emit_slot],
            mag_or: mag_or_q[emit_slot]
        };
      end

      // a blanked close has no rows to wait for
      if (arming) begin
        arm_q      <= 1'b1;
        arm_done_q <= arm_blank;
        arm_slot_q <= arm_blank ? begin_slot : work_slot_q;
      end else if (emit_armed) begin
        arm_q <= 1'b0;
      end else if (arm_q && commit_valid && commit_slot == arm_slot_q) begin
        arm_done_q <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      load_mask[s] = tags[s].valid;
    end
  end

  assign busy             = busy_q && rst_n;
  assign load             = state_q == StateIdle && handover;
  assign swap             = begin_rows || drop;
  assign issue_valid      = state_q == StateRows;
  assign issue_row        = row_q;
  assign issue_addr       = addr_q;
  assign issue_slot       = work_slot_q;
  assign issue_write_only = work_write_only_q;
  assign close_valid      = close_valid_q && rst_n;
  assign close_info       = close_info_q;
  assign fresh            = fresh_q;
  assign readable         = readable_q;

endmodule
