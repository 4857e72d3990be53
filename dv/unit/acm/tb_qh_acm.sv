module tb_qh_acm;
  import qh_pkg::*;

  localparam int unsigned Seed = 32'h5eed_0acb;
  localparam int unsigned Nominal = 1536;
  localparam int unsigned Peak = 1024;
  localparam int unsigned PassBudget = NumSlots * TriRows + 40;
  localparam int unsigned CloseBudget = 2 * TriRows;
  localparam int unsigned MaxCycles = 3_000_000;
  localparam int unsigned LatestTag = 7;
  localparam int unsigned EarliestRead = 8;

  typedef enum int {
    AmpZero,
    AmpSmall,
    AmpMedium,
    AmpFull
  } amp_e;

  logic clk;
  logic rst_n;

  qh_snap_if snap ();
  qh_close_if close ();
  qh_acc_rd_if bfp_acc ();
  qh_acc_rd_if export_acc ();
  qh_solve_if solve_req ();
  qh_matrix_if matrix ();
  qh_tri_if triangle ();

  // the bench's export reader never holds the pass
  assign close.export_hold = 1'b0;
  assign close.export_slot = '0;

  qh_acm u_acm (
      .clk       (clk),
      .rst_n     (rst_n),
      .snap      (snap),
      .close     (close),
      .bfp_acc   (bfp_acc),
      .export_acc(export_acc)
  );

  qh_bfp u_bfp (
      .clk      (clk),
      .rst_n    (rst_n),
      .close    (close),
      .solve_req(solve_req),
      .acc      (bfp_acc),
      .matrix   (matrix),
      .triangle (triangle)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  longint cycle;
  always @(posedge clk) cycle <= cycle + 1;

  // triangle order
  int tri_i[TriEntries];
  int tri_j[TriEntries];

  // stimulus controls
  int period;
  int p_valid;
  int p_start;
  int p_close;
  int p_solve;
  int p_export;
  bit traffic;
  bit all_valid;
  bit force_close;
  int force_close_slot;
  bit first_armed;
  sample_t directed[$];
  int directed_slot;
  int plan_slot[$];
  int plan_row[$];

  // blanked tags: a random bit is shown until a random cycle up to LatestTag
  // after the hand-over, then the final one, and p_blank 0 draws nothing
  typedef struct {
    int slot;
    bit valid;
    bit start;
    bit close;
    bit blanked;
    int late_at;
  } half_plan_t;

  int p_blank;
  bit late_first;
  half_plan_t half_plan[$];
  bit [NumSlots-1:0] late_blanked;
  int late_at[NumSlots];
  int tag_age;
  int plan_overruns[$];

  // reference model: open windows
  longint sum_re[NumSlots][TriEntries];
  longint sum_im[NumSlots][TriEntries];
  int win_count[NumSlots];
  int win_clip[NumSlots];
  int win_gen[NumSlots];
  int win_blank[NumSlots];

  // closes owed by the half in hand, in slot order
  int close_queue[$];
  longint owed_re[NumSlots][TriEntries];
  longint owed_im[NumSlots][TriEntries];
  int owed_count[NumSlots];
  int owed_clip[NumSlots];
  int owed_gen[NumSlots];
  int owed_blank[NumSlots];
  bit owed_restart[NumSlots];

  // closed windows as the read ports must show them
  longint closed_re[NumSlots][TriEntries];
  longint closed_im[NumSlots][TriEntries];
  bit closed_ever[NumSlots];
  bit readable_now[NumSlots];

  // statistics
  int n_handover;
  int n_overrun;
  int n_close;
  int n_close_alone;
  int n_close_start;
  int n_solve;
  int n_export;
  int n_export_stale;
  int n_bfp_rows;
  int n_tri_rows;
  int max_exp;
  int n_zero;
  int n_sat;
  longint pass_start;
  int last_pass;
  int pass_max_plain;
  int pass_with_close;
  int pass_blanked_part;
  int pass_blanked_all;
  int n_blank;
  int n_blank_start;
  int n_blank_close;
  int n_blank_close_start;
  int n_blank_window;
  int n_blank_window_solved;
  int n_late_first;
  int n_burst_overrun;
  longint handover_cycle;
  bit first_row_seen;
  bit first_read_seen;
  int first_row_gap;
  int first_read_gap;

  function automatic bit pick(int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  function automatic sample_t random_sample(amp_e amp);
    sample_t sample;
    int limit;
    case (amp)
      AmpZero:   return '0;
      AmpSmall:  limit = 3;
      AmpMedium: limit = 40;
      default:   limit = 128;
    endcase
    if (amp == AmpFull && pick(30)) begin
      sample.re = pick(50) ? -8'sd128 : 8'sd127;
      sample.im = pick(50) ? -8'sd128 : 8'sd127;
    end else begin
      sample.re = 8'($signed($urandom_range(2 * limit - 1)) - limit);
      sample.im = 8'($signed($urandom_range(2 * limit - 1)) - limit);
    end
    return sample;
  endfunction

  function automatic longint magnitude(longint value);
    return value < 0 ? -value : value;
  endfunction

  // ingest model: halves, tags and the reference accumulation
  sample_t snap_data[2][NumSlots][NumInputs];
  bit held_half;
  int boundary_timer;
  amp_e slot_amp[NumSlots];

  task automatic start_window(int s, int gen);
    for (int n = 0; n < TriEntries; n++) begin
      sum_re[s][n] = 0;
      sum_im[s][n] = 0;
    end
    win_count[s] = 0;
    win_clip[s]  = 0;
    win_blank[s] = 0;
    win_gen[s]   = gen;
  endtask

  task automatic reset_model();
    for (int s = 0; s < NumSlots; s++) begin
      start_window(s, 0);
      closed_ever[s]  = 0;
      readable_now[s] = 0;
    end
    close_queue.delete();
  endtask

  task automatic owe_close(int s, bit restart);
    for (int n = 0; n < TriEntries; n++) begin
      owed_re[s][n] = sum_re[s][n];
      owed_im[s][n] = sum_im[s][n];
    end
    owed_count[s] = win_count[s];
    owed_clip[s] = win_clip[s];
    owed_gen[s] = win_gen[s];
    owed_blank[s] = win_blank[s];
    owed_restart[s] = restart;
    if (win_count[s] == 0 && win_blank[s] != 0) n_blank_window++;
    close_queue.push_back(s);
  endtask

  task automatic count_blanked(int s);
    if (win_blank[s] < 32767) win_blank[s]++;
    n_blank++;
  endtask

  task automatic accumulate(int s, int half, bit clipped);
    for (int n = 0; n < TriEntries; n++) begin
      longint ar = longint'(snap_data[half][s][tri_i[n]].re);
      longint ai = longint'(snap_data[half][s][tri_i[n]].im);
      longint br = longint'(snap_data[half][s][tri_j[n]].re);
      longint bi = longint'(snap_data[half][s][tri_j[n]].im);
      sum_re[s][n] += ar * br + ai * bi;
      sum_im[s][n] += ai * br - ar * bi;
    end
    if (win_count[s] < 32767) win_count[s]++;
    if (clipped && win_clip[s] < 32767) win_clip[s]++;
  endtask

  // one captured spectrum: tags, data and the model's own view of the pass
  bit first_directed;

  task automatic make_half(output snap_tags_t tags);
    int half;
    int first;
    half_plan_t planned;
    half = held_half ? 0 : 1;
    first = -1;
    planned.slot = -1;
    if (half_plan.size() != 0) begin
      planned = half_plan.pop_front();
      plan_overruns.push_back(n_overrun);
    end
    for (int s = 0; s < NumSlots; s++) begin
      snap_tag_t tag;
      bit blanked;
      if (pick(3)) slot_amp[s] = amp_e'($urandom_range(3));
      tag.valid = all_valid || pick(p_valid);
      tag.clipped = pick(10);
      tag.start = pick(p_start);
      tag.close = pick(p_close) || (force_close && s == force_close_slot);
      tag.gen = gen_t'($urandom());
      tag.blanked = 1'b0;
      late_blanked[s] = 1'b0;
      late_at[s] = 0;
      if (p_blank != 0) begin
        late_blanked[s] = pick(p_blank);
        tag.blanked = pick(50);
        late_at[s] = int'($urandom_range(LatestTag));
      end
      if (planned.slot == s) begin
        tag.valid = planned.valid;
        tag.start = planned.start;
        tag.close = planned.close;
        late_blanked[s] = planned.blanked;
        late_at[s] = planned.late_at;
        tag.blanked = !late_blanked[s];
      end
      for (int k = 0; k < NumInputs; k++) begin
        snap_data[half][s][k] = random_sample(slot_amp[s]);
      end
      if (s == directed_slot && directed.size() != 0) begin
        tag.valid = 1;
        tag.start = first_directed;
        tag.close = directed.size() == 1;
        first_directed = 0;
        late_blanked[s] = 1'b0;
        late_at[s] = 0;
        tag.blanked = 1'b0;
        for (int k = 0; k < NumInputs; k++) snap_data[half][s][k] = '0;
        snap_data[half][s][0] = directed.pop_front();
      end
      // the first snapshot of the pass shows its final bit as late as allowed
      if (late_first && tag.valid && first < 0) begin
        first = s;
        late_blanked[s] = pick(50);
        late_at[s] = LatestTag;
        tag.blanked = !late_blanked[s];
        if (late_blanked[s]) n_late_first++;
      end
      if (late_at[s] == 0) tag.blanked = late_blanked[s];
      tags[s] = tag;
      blanked = tag.valid && late_blanked[s];

      // a blanked snapshot is absent, and only its count is kept
      if (tag.close && tag.start) begin
        owe_close(s, 1);
        start_window(s, int'(tag.gen));
        if (blanked) count_blanked(s);
        else if (tag.valid) accumulate(s, half, tag.clipped);
      end else if (tag.start) begin
        start_window(s, int'(tag.gen));
        if (blanked) count_blanked(s);
        else if (tag.valid) accumulate(s, half, tag.clipped);
      end else begin
        if (blanked) count_blanked(s);
        else if (tag.valid) accumulate(s, half, tag.clipped);
        if (tag.close) owe_close(s, 0);
      end
      if (blanked) begin
        if (tag.start && tag.close) n_blank_close_start++;
        else if (tag.start) n_blank_start++;
        else if (tag.close) n_blank_close++;
      end
      if (tag.close) begin
        n_close++;
        if (tag.start) n_close_start++;
        else if (!tag.valid) n_close_alone++;
      end
    end
    held_half = half[0];
  endtask

  task automatic hand_over();
    snap_tags_t tags;
    make_half(tags);
    snap.handover <= 1'b1;
    snap.half <= held_half;
    snap.tags <= tags;
    tag_age <= 0;
    n_handover++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      snap.handover  <= 1'b0;
      boundary_timer <= 0;
      for (int s = 0; s < NumSlots; s++) late_at[s] = 0;
      if (first_armed) hand_over();
    end else begin
      snap.handover <= 1'b0;
      tag_age <= tag_age + 1;
      for (int s = 0; s < NumSlots; s++) begin
        if (late_at[s] == tag_age + 1) snap.tags[s].blanked <= late_blanked[s];
      end
      if (traffic && boundary_timer + 1 >= period) begin
        boundary_timer <= 0;
        if (snap.busy) begin
          n_overrun++;
        end else begin
          hand_over();
        end
      end else begin
        boundary_timer <= boundary_timer + 1;
      end
    end
  end

  // snapshot read port, two cycles
  logic  rd_valid_q;
  slot_t rd_slot_q;
  beat_t rd_beat_q;
  always @(posedge clk) begin
    rd_valid_q <= snap.rd_en;
    rd_slot_q  <= snap.rd_slot;
    rd_beat_q  <= snap.rd_beat;
    if (rd_valid_q) begin
      for (int k = 0; k < InputsPerBeat; k++) begin
        snap.rd_data[k] <= snap_data[held_half][rd_slot_q][int'(rd_beat_q)*InputsPerBeat+k];
      end
    end
  end

  // pass length and owed closes
  always @(posedge clk) begin
    if (!rst_n) begin
      pass_start <= -1;
    end else begin
      if (snap.handover) pass_start <= cycle;
      if (pass_start >= 0 && !snap.busy && !snap.handover && cycle > pass_start + 1) begin
        last_pass = int'(cycle - pass_start);
        pass_start <= -1;
        if (close_queue.size() != 0) begin
          $fatal(1, "pass ended with %0d closes owed, first slot %0d", close_queue.size(),
                 close_queue[0]);
        end
      end
    end
  end

  // the first row and the first blanked-bit read of every pass, from the hand-over
  always @(posedge clk) begin
    if (!rst_n) begin
      first_row_seen  <= 1'b1;
      first_read_seen <= 1'b1;
    end else begin
      if (snap.handover) begin
        handover_cycle  <= cycle;
        first_row_seen  <= 1'b0;
        first_read_seen <= 1'b0;
      end
      if (!first_row_seen && u_acm.issue_valid && u_acm.issue_row == '0) begin
        first_row_seen <= 1'b1;
        if (cycle - handover_cycle < longint'(EarliestRead)) begin
          $fatal(1, "first row %0d cycles after the hand-over", cycle - handover_cycle);
        end
        if (first_row_gap < 0 || int'(cycle - handover_cycle) < first_row_gap) begin
          first_row_gap = int'(cycle - handover_cycle);
        end
      end
      if (!first_read_seen && (u_acm.u_ctrl.begin_rows || u_acm.u_ctrl.drop)) begin
        first_read_seen <= 1'b1;
        if (first_read_gap < 0 || int'(cycle - handover_cycle) < first_read_gap) begin
          first_read_gap = int'(cycle - handover_cycle);
        end
      end
    end
  end

  // expected block floating point result of the solve in flight
  int expect_slot;
  int expect_exp;
  longint expect_trace;
  bit expect_zero;
  gen_t expect_gen;
  int expect_mant_re[TriEntries];
  int expect_mant_im[TriEntries];
  bit solver_busy;
  longint start_cycle;
  int bfp_latency;

  task automatic expect_matrix(int s);
    longint top;
    int e;
    top = 0;
    expect_trace = 0;
    expect_zero = 1;
    for (int n = 0; n < TriEntries; n++) begin
      if (magnitude(closed_re[s][n]) > top) top = magnitude(closed_re[s][n]);
      if (magnitude(closed_im[s][n]) > top) top = magnitude(closed_im[s][n]);
      if (closed_re[s][n] != 0 || closed_im[s][n] != 0) expect_zero = 0;
      if (tri_i[n] == tri_j[n]) expect_trace += closed_re[s][n];
    end
    e = 0;
    while (top >= (longint'(1) << (MantWidth - 1 + e))) e++;
    expect_exp = e;
    if (e > max_exp) max_exp = e;
    if (expect_zero) n_zero++;
    for (int n = 0; n < TriEntries; n++) begin
      longint re;
      longint im;
      re = closed_re[s][n];
      im = closed_im[s][n];
      if (e > 0) begin
        re = (re + (longint'(1) << (e - 1))) >>> e;
        im = (im + (longint'(1) << (e - 1))) >>> e;
      end
      if (re > 131071) begin
        re = 131071;
        n_sat++;
      end
      if (im > 131071) begin
        im = 131071;
        n_sat++;
      end
      expect_mant_re[n] = int'(re);
      expect_mant_im[n] = int'(im);
    end
  endtask

  // host side: sched's close handling, the solve start and export reads
  typedef enum int {
    HostIdle,
    HostStart,
    HostReading,
    HostDone
  } host_e;

  host_e host_state;
  int host_timer;
  bit host_solve;
  bit host_seen_reading;
  int host_slot;
  bit export_busy;
  int export_slot_q;
  int export_row_q;

  typedef struct {
    int slot;
    int row;
    bit must_read;
    bit closed;
    bit to_bfp;
    longint due;
  } read_t;

  read_t reads[$];
  longint grant_re[$][TriRowEntries];
  longint grant_im[$][TriRowEntries];

  task automatic check_info(int s);
    longint mag_or;
    mag_or = 0;
    for (int n = 0; n < TriEntries; n++) begin
      mag_or |= magnitude(owed_re[s][n]);
      mag_or |= magnitude(owed_im[s][n]);
    end
    if (close.info.gen !== gen_t'(owed_gen[s]) || int'(close.info.snap_count) != owed_count[s]
        || int'(close.info.clip_count) != owed_clip[s] || close.info.mag_or !== mag_or[31:0]
        || int'(close.info.blank_count) != owed_blank[s]) begin
      $fatal(
          1,
          "close of slot %0d: gen %0d count %0d clip %0d blanked %0d or %h, expected %0d %0d %0d %0d %h",
          s, close.info.gen, close.info.snap_count, close.info.clip_count, close.info.blank_count,
          close.info.mag_or, owed_gen[s], owed_count[s], owed_clip[s], owed_blank[s], mag_or[31:0]);
    end
  endtask

  task automatic note_grant(int s, int row, bit to_bfp);
    read_t  read;
    longint row_re[TriRowEntries];
    longint row_im[TriRowEntries];
    read.slot = s;
    read.row = row;
    read.must_read = readable_now[s];
    read.closed = closed_ever[s];
    read.to_bfp = to_bfp;
    read.due = cycle + longint'(AccReadLatency);
    for (int k = 0; k < TriRowEntries; k++) begin
      row_re[k] = closed_re[s][row*TriRowEntries+k];
      row_im[k] = closed_im[s][row*TriRowEntries+k];
    end
    reads.push_back(read);
    grant_re.push_back(row_re);
    grant_im.push_back(row_im);
  endtask

  task automatic check_return(bit to_bfp, acc_row_t data, bit stale);
    read_t read;
    if (reads.size() == 0) $fatal(1, "read data without a granted read");
    read = reads.pop_front();
    if (read.due != cycle || read.to_bfp != to_bfp) begin
      $fatal(1, "read of slot %0d row %0d returned at cycle %0d, due %0d", read.slot, read.row,
             cycle, read.due);
    end
    if (read.must_read && stale) begin
      $fatal(1, "read of closed slot %0d row %0d returned stale", read.slot, read.row);
    end
    if (!read.closed && !stale) begin
      $fatal(1, "read of never closed slot %0d returned without stale", read.slot);
    end
    if (to_bfp && stale) $fatal(1, "readout of slot %0d row %0d stale", read.slot, read.row);
    if (!stale) begin
      for (int k = 0; k < TriRowEntries; k++) begin
        if (longint'(data[k].re) != grant_re[0][k] || longint'(data[k].im) != grant_im[0][k]) begin
          $fatal(1, "slot %0d row %0d lane %0d: read %0d %0d, expected %0d %0d", read.slot,
                 read.row, k, data[k].re, data[k].im, grant_re[0][k], grant_im[0][k]);
        end
      end
    end else begin
      n_export_stale++;
    end
    void'(grant_re.pop_front());
    void'(grant_im.pop_front());
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      host_state = HostIdle;
      close.done <= 1'b0;
      solve_req.start <= 1'b0;
      solve_req.job <= '0;
      export_acc.req <= 1'b0;
      export_busy = 0;
      if (first_armed) begin
        export_acc.req  <= 1'b1;
        export_acc.slot <= slot_t'($urandom());
        export_acc.row  <= tri_row_idx_t'($urandom_range(TriRows - 1));
        export_busy = 1;
      end
      reads.delete();
      grant_re.delete();
      grant_im.delete();
    end else begin
      close.done <= 1'b0;
      solve_req.start <= 1'b0;

      // returns first, then the close, then new grants
      if (bfp_acc.rvalid) check_return(1, bfp_acc.rdata, bfp_acc.stale);
      if (export_acc.rvalid) check_return(0, export_acc.rdata, export_acc.stale);
      if (reads.size() != 0 && reads[0].due < cycle) $fatal(1, "read data missing");

      if (snap.handover) begin
        for (int s = 0; s < NumSlots; s++) begin
          if (snap.tags[s].valid || snap.tags[s].start) readable_now[s] = 0;
        end
      end

      if (close.valid) begin
        int s;
        s = int'(close.info.slot);
        if (host_state != HostIdle) $fatal(1, "close of slot %0d before the last was released", s);
        if (close_queue.size() == 0 || close_queue[0] != s) begin
          $fatal(1, "close of slot %0d not owed", s);
        end
        void'(close_queue.pop_front());
        check_info(s);
        for (int n = 0; n < TriEntries; n++) begin
          closed_re[s][n] = owed_re[s][n];
          closed_im[s][n] = owed_im[s][n];
        end
        closed_ever[s] = 1;
        readable_now[s] = 1;
        host_slot = s;
        host_solve = !solver_busy && pick(p_solve);
        if (host_solve && owed_count[s] == 0 && owed_blank[s] != 0) n_blank_window_solved++;
        host_timer = host_solve ? int'($urandom_range(3)) : int'($urandom_range(8));
        host_state = host_solve ? HostStart : HostDone;
      end

      case (host_state)
        HostStart: begin
          if (host_timer == 0) begin
            solve_job_t job;
            job = '0;
            job.slot = slot_t'(host_slot);
            job.gen = gen_t'(owed_gen[host_slot]);
            job.channel = channel_t'($urandom());
            solve_req.start <= 1'b1;
            solve_req.job   <= job;
            start_cycle = cycle + 1;
            expect_matrix(host_slot);
            expect_slot = host_slot;
            expect_gen  = job.gen;
            solver_busy <= 1'b1;
            n_solve++;
            host_seen_reading = 0;
            host_state = HostReading;
          end else begin
            host_timer--;
          end
        end
        HostReading: begin
          if (solve_req.reading) begin
            host_seen_reading = 1;
          end else if (host_seen_reading) begin
            host_timer = int'($urandom_range(3));
            host_state = HostDone;
          end
        end
        HostDone: begin
          if (host_timer == 0) begin
            close.done <= 1'b1;
            if (owed_restart[host_slot]) readable_now[host_slot] = 0;
            host_state = HostIdle;
          end else begin
            host_timer--;
          end
        end
        default: ;
      endcase

      // readout grants
      if (bfp_acc.req && bfp_acc.gnt) begin
        note_grant(int'(bfp_acc.slot), int'(bfp_acc.row), 1);
        n_bfp_rows++;
      end
      if (export_acc.req && export_acc.gnt) begin
        note_grant(int'(export_acc.slot), int'(export_acc.row), 0);
        n_export++;
        export_acc.req <= 1'b0;
        export_busy = 0;
      end

      // export, planned rows first, else mostly the slot just closed
      if (!export_busy && plan_slot.size() != 0) begin
        export_busy = 1;
        export_acc.req  <= 1'b1;
        export_acc.slot <= slot_t'(plan_slot.pop_front());
        export_acc.row  <= tri_row_idx_t'(plan_row.pop_front());
      end else if (!export_busy && pick(p_export)) begin
        export_busy   = 1;
        export_slot_q = pick(70) ? host_slot : int'($urandom_range(NumSlots - 1));
        export_row_q  = int'($urandom_range(TriRows - 1));
        export_acc.req  <= 1'b1;
        export_acc.slot <= slot_t'(export_slot_q);
        export_acc.row  <= tri_row_idx_t'(export_row_q);
      end
    end
  end

  // solver side: check the matrix record and read the whole triangle back
  int tri_next;
  int tri_pending[$];
  always @(posedge clk) begin
    if (!rst_n) begin
      solver_busy <= 1'b0;
      triangle.rd_en <= 1'b0;
      triangle.rd_row <= '0;
      tri_next <= -1;
      tri_pending.delete();
    end else begin
      triangle.rd_en <= 1'b0;
      if (matrix.valid) begin
        if (int'(matrix.exponent) != expect_exp || matrix.zero !== expect_zero
            || longint'(signed'(matrix.trace)) != expect_trace
            || int'(matrix.job.slot) != expect_slot || matrix.job.gen !== expect_gen) begin
          $fatal(1, "matrix of slot %0d: exponent %0d trace %0d zero %0d, expected %0d %0d %0d",
                 expect_slot, matrix.exponent, $signed(matrix.trace), matrix.zero, expect_exp,
                 expect_trace, expect_zero);
        end
        tri_next <= 0;
        if (int'(cycle - start_cycle) > bfp_latency) bfp_latency = int'(cycle - start_cycle);
      end
      if (tri_next >= 0 && tri_next < int'(TriRows)) begin
        if (pick(70)) begin
          triangle.rd_en  <= 1'b1;
          triangle.rd_row <= tri_row_idx_t'(tri_next);
          tri_pending.push_back(tri_next);
          tri_next <= tri_next + 1;
        end
      end
    end
  end

  // triangle read data, two cycles after rd_en
  logic [TriReadLatency-1:0] tri_valid_q;
  always @(posedge clk) begin
    if (!rst_n) begin
      tri_valid_q <= '0;
    end else begin
      tri_valid_q <= {tri_valid_q[TriReadLatency-2:0], triangle.rd_en};
      if (tri_valid_q[TriReadLatency-1]) begin
        int row;
        row = tri_pending.pop_front();
        for (int k = 0; k < TriRowEntries; k++) begin
          int n;
          n = row * TriRowEntries + k;
          if (int'(triangle.rd_data[k].re) != expect_mant_re[n]
              || int'(triangle.rd_data[k].im) != expect_mant_im[n]) begin
            $fatal(1, "triangle slot %0d entry %0d: %0d %0d, expected %0d %0d", expect_slot, n,
                   triangle.rd_data[k].re, triangle.rd_data[k].im, expect_mant_re[n],
                   expect_mant_im[n]);
          end
        end
        n_tri_rows++;
        if (row == int'(TriRows) - 1) begin
          solver_busy <= 1'b0;
          tri_next <= -1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (cycle > longint'(MaxCycles)) $fatal(1, "watchdog: %0d cycles", cycle);
    if (pass_start >= 0 && cycle - pass_start > 4 * Nominal) begin
      $fatal(1, "watchdog: pass running for %0d cycles", cycle - pass_start);
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // leave reset with an export read and a handover in the first cycle
  task automatic release_reset();
    @(negedge clk);
    reset_model();
    first_armed = 1;
    @(negedge clk);
    rst_n = 1;
    first_armed = 0;
  endtask

  task automatic wait_idle();
    traffic = 0;
    while (snap.busy || snap.handover || pass_start >= 0 || close_queue.size() != 0
           || host_state != HostIdle || solver_busy || export_busy || plan_slot.size() != 0) begin
      @(posedge clk);
    end
    wait_cycles(4);
  endtask

  // one pass started at a quiet time, all slots valid, measured
  task automatic measure_pass(bit with_close, int blank_percent, output int length);
    wait_idle();
    p_blank = blank_percent;
    all_valid = 1;
    p_start = 0;
    p_close = 0;
    p_export = 0;
    p_solve = 100;
    force_close = with_close;
    force_close_slot = 0;
    period = Nominal;
    traffic = 1;
    while (!snap.handover) @(posedge clk);
    traffic = 0;
    force_close = 0;
    @(posedge clk);
    if (with_close) begin
      // export reads every row of the closing slot as the bus drains
      while (!close.valid) @(posedge clk);
      for (int row = 0; row < int'(TriRows); row++) begin
        wait_cycles(int'($urandom_range(8, 3)));
        plan_slot.push_back(force_close_slot);
        plan_row.push_back(row);
      end
    end
    while (pass_start >= 0) @(posedge clk);
    length  = last_pass;
    p_blank = 0;
    wait_idle();
  endtask

  // one planned slot per half, the others random
  task automatic plan(int slot, bit valid, bit start, bit close, bit blanked);
    half_plan.push_back('{slot: slot, valid: valid, start: start, close: close,
                        blanked: blanked, late_at: int'($urandom_range(LatestTag))});
  endtask

  task automatic run_plan();
    traffic = 1;
    while (half_plan.size() != 0) @(posedge clk);
    wait_idle();
  endtask

  initial begin
    begin
      int unsigned seed;
      if (!$value$plusargs("seed=%d", seed)) seed = Seed;
      void'($urandom(seed));
    end
    begin
      int n;
      n = 0;
      for (int i = 0; i < NumInputs; i++) begin
        for (int j = i; j < NumInputs; j++) begin
          tri_i[n] = i;
          tri_j[n] = j;
          if (n != int'(tri_index(i, j))) $fatal(1, "triangle order");
          n++;
        end
      end
    end
    for (int s = 0; s < NumSlots; s++) slot_amp[s] = amp_e'($urandom_range(3));
    reset_model();
    cycle = 0;
    held_half = 0;
    traffic = 0;
    all_valid = 0;
    force_close = 0;
    period = Nominal;
    p_valid = 70;
    p_start = 8;
    p_close = 8;
    p_solve = 70;
    p_export = 20;
    first_armed = 0;
    p_blank = 0;
    late_first = 0;
    first_row_gap = -1;
    first_read_gap = -1;
    rst_n = 0;
    wait_cycles(5);
    release_reset();
    traffic = 1;

    // random tags at the nominal rate
    wait_cycles(250 * Nominal);

    // reset in mid pass, then traffic again
    while (!snap.busy) @(posedge clk);
    wait_cycles(int'($urandom_range(600, 50)));
    traffic = 0;
    @(negedge clk);
    rst_n = 0;
    wait_cycles(3);
    release_reset();
    traffic = 1;
    wait_cycles(60 * Nominal);

    // long windows of loud inputs for large exponents
    p_valid = 90;
    p_start = 1;
    p_close = 1;
    wait_cycles(150 * Nominal);

    // every slot valid at the peak rate, busy overruns allowed
    all_valid = 1;
    p_start = 4;
    p_close = 4;
    period = Peak;
    wait_cycles(120 * Peak);
    all_valid = 0;

    // one diagonal at 2^18 - 1 rounds past the mantissa and saturates
    wait_idle();
    p_valid = 30;
    p_start = 0;
    p_close = 0;
    p_solve = 100;
    directed_slot = 5;
    first_directed = 1;
    repeat (7) directed.push_back('{re: -8'sd128, im: -8'sd128});
    directed.push_back('{re: -8'sd127, im: -8'sd127});
    directed.push_back('{re: -8'sd22, im: -8'sd5});
    traffic = 1;
    while (directed.size() != 0) @(posedge clk);
    wait_idle();

    // pass budget
    measure_pass(0, 0, pass_max_plain);
    measure_pass(1, 0, pass_with_close);
    $display("MEASURED acm pass, 32 slots: %0d cycles (budget %0d)", pass_max_plain, PassBudget);
    $display(
        "MEASURED acm pass, 32 slots with a solved close and its export: %0d cycles (budget %0d)",
        pass_with_close, PassBudget + CloseBudget);
    $display("MEASURED bfp, solve start to matrix valid: %0d cycles", bfp_latency);
    $display("handovers %0d overruns %0d closes %0d (alone %0d, with start %0d) solves %0d",
             n_handover, n_overrun, n_close, n_close_alone, n_close_start, n_solve);
    $display("rows read: readout %0d export %0d (stale %0d) triangle %0d", n_bfp_rows, n_export,
             n_export_stale, n_tri_rows);
    $display("largest exponent %0d, zero matrices %0d, saturated parts %0d", max_exp, n_zero,
             n_sat);
    if (pass_max_plain > int'(PassBudget)) $fatal(1, "pass over budget");
    if (pass_with_close > int'(PassBudget + CloseBudget)) $fatal(1, "pass with close over budget");
    if (n_close_alone == 0 || n_close_start == 0 || n_solve < 20 || max_exp < 3 || n_zero == 0
        || n_export_stale == 0 || n_sat == 0) begin
      $fatal(1, "coverage short");
    end
    $display("MEASURED first row of a pass after its hand-over: %0d cycles (at least %0d)",
             first_row_gap, EarliestRead);

    // blanked snapshots among random tags at the nominal rate
    p_valid  = 70;
    p_start  = 8;
    p_close  = 8;
    p_solve  = 70;
    p_export = 20;
    p_blank  = 20;
    period   = Nominal;
    traffic  = 1;
    wait_cycles(120 * Nominal);

    // every slot valid at the peak rate, and the first snapshot of each pass
    // showing its final bit in the last cycle allowed
    all_valid = 1;
    p_start = 4;
    p_close = 4;
    period = Peak;
    late_first = 1;
    wait_cycles(80 * Peak);
    late_first = 0;
    all_valid  = 0;

    // a burst then a quiet spectrum of slot 30 across an overrun
    wait_idle();
    all_valid = 1;
    p_start = 0;
    p_close = 0;
    p_solve = 100;
    p_blank = 0;
    period = Peak - 64;
    plan_overruns.delete();
    plan(30, 1, 1, 0, 0);
    plan(30, 1, 0, 0, 1);
    plan(30, 1, 0, 0, 0);
    plan(30, 1, 0, 1, 0);
    run_plan();
    if (plan_overruns[2] > plan_overruns[1]) n_burst_overrun++;
    all_valid = 0;

    // close and start together on blanked snapshots, and fully blanked windows
    p_valid = 70;
    p_blank = 20;
    period = Nominal;
    plan(12, 1, 1, 0, 0);
    plan(12, 1, 1, 1, 1);
    plan(12, 1, 0, 0, 0);
    plan(12, 1, 1, 1, 1);
    plan(12, 1, 0, 0, 1);
    plan(12, 1, 0, 1, 1);
    plan(12, 1, 1, 0, 1);
    plan(12, 0, 0, 1, 0);
    plan(12, 0, 1, 0, 0);
    plan(12, 1, 0, 0, 1);
    plan(12, 0, 0, 0, 0);
    plan(12, 1, 1, 1, 1);
    plan(12, 1, 0, 1, 1);
    run_plan();

    // shorter passes
    measure_pass(0, 30, pass_blanked_part);
    measure_pass(0, 100, pass_blanked_all);
    $display("MEASURED acm pass, 32 slots, about 30%% blanked: %0d cycles", pass_blanked_part);
    $display("MEASURED acm pass, 32 slots, all blanked: %0d cycles", pass_blanked_all);
    $display("MEASURED first blanked-bit read of a pass after its hand-over: %0d cycles",
             first_read_gap);
    $display("blanked %0d (start %0d, close %0d, close with start %0d), late first %0d", n_blank,
             n_blank_start, n_blank_close, n_blank_close_start, n_late_first);
    $display("fully blanked windows %0d (solved %0d), burst across an overrun %0d", n_blank_window,
             n_blank_window_solved, n_burst_overrun);
    if (pass_blanked_part > pass_max_plain || pass_blanked_all > pass_blanked_part) begin
      $fatal(1, "a pass with blanked snapshots is longer");
    end
    if (first_read_gap < int'(EarliestRead)) $fatal(1, "blanked bit read too early");
    if (n_blank_start == 0 || n_blank_close == 0 || n_blank_close_start == 0
        || n_blank_window_solved == 0 || n_late_first == 0 || n_burst_overrun == 0) begin
      $fatal(1, "blanking coverage short");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
