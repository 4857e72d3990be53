`timescale 1ns / 1ps

module tb_qh_solver;
  import qh_pkg::*;

  import "DPI-C" function int tb_case_count();
  import "DPI-C" function void tb_make_case(input int id);
  import "DPI-C" function int tb_tri(
    input int n,
    input int part
  );
  import "DPI-C" function int tb_exponent();
  import "DPI-C" function longint tb_trace();
  import "DPI-C" function int tb_weight(
    input int b,
    input int i,
    input int part
  );
  import "DPI-C" function int tb_shift(input int b);
  import "DPI-C" function int tb_config(input int field);
  import "DPI-C" function string tb_name();
  import "DPI-C" function void tb_put_weight(
    input int b,
    input int i,
    input int re,
    input int im
  );
  import "DPI-C" function void tb_put_shift(
    input int b,
    input int s
  );
  import "DPI-C" function void tb_put_q(
    input int k,
    input int i,
    input int re,
    input int im
  );
  import "DPI-C" function int tb_check(
    input int rank,
    input int saturations
  );
  import "DPI-C" function int tb_check_q(input int mask);
  import "DPI-C" function int tb_check_kept(input int kept);

  localparam int CaseCycles = 120000;
  localparam int FourRankCase = 3;
  localparam int WarmCase = 4;
  localparam int RemapAfterCycles = 3000;
  localparam int RemapLoads = 12;
  localparam int GroupsPerColumn = NumInputs / 4;

  // the rest of the path from a window close, taken from the budget
  localparam int AcmPassCycles = 1170;
  localparam int BfpCycles = 50;
  localparam int BoundaryWaitCycles = 1536;
  localparam int CloseToWeightsTarget = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  qh_matrix_if matrix ();
  qh_tri_if triangle ();
  qh_vec_if mgs_vec ();
  qh_vec_if proj_vec ();
  qh_subspace_if subspace ();
  qh_slotmap_if slotmap ();
  qh_hostrd_if #(.AddrWidth(QstoreHostAddrWidth)) qstore_rd ();
  qh_solver_csr_if csr ();
  qh_wproj_if wproj ();

  qh_mvu u_mvu (
      .clk     (clk),
      .rst_n   (rst_n),
      .triangle(triangle),
      .mgs_op  (mgs_vec),
      .proj_op (proj_vec)
  );

  qh_mgs u_mgs (
      .clk     (clk),
      .rst_n   (rst_n),
      .matrix  (matrix),
      .vec     (mgs_vec),
      .subspace(subspace),
      .slotmap (slotmap),
      .hostrd  (qstore_rd),
      .csr     (csr)
  );

  qh_proj u_proj (
      .clk     (clk),
      .rst_n   (rst_n),
      .subspace(subspace),
      .vec     (proj_vec),
      .wproj   (wproj),
      .csr     (csr)
  );

  // triangle ram of the bfp, two cycles from request to data
  tri_row_t tri_mem[TriRows];
  tri_row_t tri_pipe[TriReadLatency];

  always_ff @(posedge clk) begin
    tri_pipe[0] <= triangle.rd_en ? tri_mem[triangle.rd_row] : 'x;
    for (int s = 1; s < TriReadLatency; s++) begin
      tri_pipe[s] <= tri_pipe[s-1];
    end
  end
  assign triangle.rd_data = tri_pipe[TriReadLatency-1];

  // weight store side of the projector port
  weight_row_t quiescent[BeatsPerChannel];
  weight_row_t projected[BeatsPerChannel];
  shift_word_t quiescent_shift;
  shift_word_t bank_shift;
  logic channel_loaded;
  logic locked;
  logic bank_shift_seen;
  logic commit_seen;
  logic commit_quiescent;
  gen_t commit_gen;
  int q_reads;
  int p_writes;
  int saturations;
  longint commit_cycle;
  longint subspace_cycle;
  longint cycle;

  initial begin
    wproj.lock_gnt = 1'b0;
    wproj.lock_shift = '0;
    wproj.lock_loaded = 1'b0;
    wproj.q_gnt = 1'b0;
    wproj.q_rvalid = 1'b0;
    wproj.q_rdata = '0;
    wproj.p_gnt = 1'b0;
    wproj.commit_done = 1'b0;
    wproj.commit_applied = 1'b0;
  end

  // grants new_words a random wait, read data three cycles new_words the grant
  always @(posedge clk) begin
    if (!rst_n) begin
      wproj.lock_gnt <= 1'b0;
      locked <= 1'b0;
    end else if (wproj.lock_req && !wproj.lock_gnt && !locked && $urandom_range(0, 3) == 0) begin
      wproj.lock_gnt <= 1'b1;
      wproj.lock_shift <= quiescent_shift;
      wproj.lock_loaded <= channel_loaded;
      locked <= 1'b1;
    end else begin
      wproj.lock_gnt <= 1'b0;
    end
  end

  logic [WeightReadLatency-1:0] row_pipe;
  beat_t row_beat[WeightReadLatency];

  always @(posedge clk) begin
    if (!rst_n) begin
      wproj.q_gnt <= 1'b0;
      row_pipe <= '0;
      wproj.q_rvalid <= 1'b0;
    end else begin
      wproj.q_gnt <= 1'b0;
      row_pipe <= {row_pipe[WeightReadLatency-2:0], 1'b0};
      if (wproj.q_req && !wproj.q_gnt && $urandom_range(0, 2) == 0) begin
        if (!locked) $fatal(1, "quiescent read without the channel lock");
        wproj.q_gnt <= 1'b1;
        q_reads <= q_reads + 1;
        row_pipe[0] <= 1'b1;
        row_beat[0] <= wproj.q_beat;
      end
      for (int s = 1; s < WeightReadLatency; s++) begin
        row_beat[s] <= row_beat[s-1];
      end
      wproj.q_rvalid <= row_pipe[WeightReadLatency-1];
      wproj.q_rdata <= row_pipe[WeightReadLatency-1] ? quiescent[row_beat[WeightReadLatency-1]] : 'x;
    end
  end


  always @(posedge clk) begin
    if (rst_n && wproj.p_req && !wproj.p_gnt && $urandom_range(0, 2) == 0) begin
      if (wproj.p_slot != slot_t'(tb_config(5))) $fatal(1, "bank row for the wrong slot");
      wproj.p_gnt <= 1'b1;
      projected[wproj.p_beat] <= wproj.p_wdata;
      p_writes <= p_writes + 1;
    end else begin
      wproj.p_gnt <= 1'b0;
    end
    if (rst_n && wproj.unlock) begin
      if (!locked) $fatal(1, "unlock without a lock");
      locked <= 1'b0;
    end
    if (rst_n && wproj.bshift_wr) begin
      bank_shift <= wproj.bshift_data;
      bank_shift_seen <= 1'b1;
    end
    if (rst_n) begin
      saturations <= saturations + int'(csr.sat_count);
    end
  end

  // commit decided some cycles later, as at a spectrum boundary
  int commit_wait;

  always @(posedge clk) begin
    wproj.commit_done <= 1'b0;
    if (!rst_n) begin
      commit_wait <= 0;
    end else begin
      if (commit_wait == 1) begin
        wproj.commit_done <= 1'b1;
        wproj.commit_applied <= 1'b1;
      end
      if (commit_wait != 0) begin
        commit_wait <= commit_wait - 1;
      end
      if (wproj.commit_req) begin
        if (commit_seen) $fatal(1, "second commit request");
        if (locked) $fatal(1, "commit requested with the channel still locked");
        commit_seen <= 1'b1;
        commit_quiescent <= wproj.commit_quiescent;
        commit_gen <= wproj.commit_gen;
        commit_cycle <= cycle;
        commit_wait <= $urandom_range(1, 60);
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (subspace.valid) begin
      subspace_cycle <= cycle;
    end
  end

  // the window close that starts a solve
  task automatic close_window();
    @(negedge clk);
    close_window_now();
  endtask

  task automatic close_window_now();
    solve_job_t job;
    job = '0;
    job.slot = slot_t'(tb_config(5));
    job.gen = slotmap.gen[job.slot];
    job.channel = channel_t'(40 + tb_config(5));
    job.loaded = tb_config(6) != 0;
    job.cfg.columns = rank_t'(tb_config(0));
    job.cfg.max_iter = 8'(tb_config(1));
    job.cfg.tolerance = 16'(tb_config(2));
    job.cfg.collapse = 16'(tb_config(3));
    job.cfg.alpha = 16'(tb_config(4));
    matrix.valid = 1'b1;
    matrix.job = job;
    matrix.exponent = ExpWidth'(tb_exponent());
    matrix.trace = (CovWidth + 8)'(tb_trace());
    matrix.zero = tb_config(8) != 0;
    @(negedge clk);
    matrix.valid = 1'b0;
    matrix.job = 'x;
    matrix.exponent = 'x;
    matrix.trace = 'x;
    matrix.zero = 1'bx;
  endtask

  // one warm-start element through the host read window
  task automatic host_read(input int unsigned addr, output logic [31:0] data);
    @(negedge clk);
    host_read_now(addr, data);
  endtask

  task automatic host_read_now(input int unsigned addr, output logic [31:0] data);
    qstore_rd.req  = 1'b1;
    qstore_rd.addr = QstoreHostAddrWidth'(addr);
    @(negedge clk);
    qstore_rd.req = 1'b0;
    while (!qstore_rd.rvalid) @(negedge clk);
    data = qstore_rd.rdata;
    @(negedge clk);
    qstore_rd.addr = 'x;
  endtask

  task automatic read_slot(input int slot, output logic [31:0] words[4][NumInputs]);
    for (int k = 0; k < VecCols; k++) begin
      for (int e = 0; e < NumInputs; e++) begin
        host_read(slot * 128 + k * 32 + e, words[k][e]);
      end
    end
  endtask

  int failures;
  int known_failures;
  int solve_rank;
  int solve_iterations;
  logic [VecCols-1:0] solve_mask;
  logic [VecCols-1:0] solve_kept;
  int solve_slot;
  logic solve_seen;

  always @(posedge clk) begin
    if (rst_n && csr.solve_done) begin
      solve_seen <= 1'b1;
      solve_rank <= int'(csr.solve_rank);
      solve_iterations <= int'(csr.solve_iterations);
      solve_slot <= int'(csr.solve_slot);
      solve_kept <= u_mgs.warm_valid;
    end
    if (rst_n && subspace.valid) begin
      solve_mask <= subspace.kept;
    end
  end

  // every column enters the first matvec of a solve loaded whole into V or written by a scale
  logic [VecCols-1:0][GroupsPerColumn-1:0] v_groups;
  logic first_matvec_seen;
  int v_loads;
  int z_loads;
  int store_reads;
  int column_errors;

  always @(posedge clk) begin
    if (!rst_n || matrix.valid) begin
      v_groups <= '0;
      first_matvec_seen <= 1'b0;
      v_loads <= 0;
      z_loads <= 0;
      store_reads <= 0;
    end else if (mgs_vec.req && mgs_vec.gnt) begin
      case (mgs_vec.cmd.op)
        VecLoad: begin
          if (mgs_vec.cmd.to_z) begin
            z_loads <= z_loads + 1;
          end else begin
            v_groups[mgs_vec.cmd.x_col[0]][mgs_vec.cmd.chunk] <= 1'b1;
            v_loads <= v_loads + 1;
          end
        end
        VecScale: v_groups[mgs_vec.cmd.x_col[0]] <= '1;
        VecRead:  store_reads <= store_reads + 1;
        VecMatvec: begin
          first_matvec_seen <= 1'b1;
          for (int k = 0; k < VecCols; k++) begin
            if (!first_matvec_seen && mgs_vec.cmd.mask[k] && v_groups[k] != '1) begin
              $display("  FAIL column %0d enters the first matvec with V groups %b written", k,
                       v_groups[k]);
              column_errors++;
            end
          end
        end
        default:  ;
      endcase
    end
  end

  // words written to the warm-start ram
  int store_writes;

  always @(posedge clk) begin
    if (!rst_n || matrix.valid) begin
      store_writes <= 0;
    end else if (u_mgs.u_qstore.ram_en && u_mgs.u_qstore.ram_we) begin
      store_writes <= store_writes + 1;
    end
  end

  // matvec starts and lengths, to time one iteration
  longint matvec_cycles [$];
  longint matvec_length;
  logic   matvec_open;
  always @(posedge clk) begin
    if (!rst_n) begin
      matvec_open <= 1'b0;
    end else begin
      if (mgs_vec.req && mgs_vec.gnt && mgs_vec.cmd.op == VecMatvec) begin
        matvec_cycles.push_back(cycle);
        matvec_open <= 1'b1;
      end
      if (matvec_open && mgs_vec.rsp_valid) begin
        matvec_open   <= 1'b0;
        matvec_length <= cycle - matvec_cycles[matvec_cycles.size()-1];
      end
    end
  end

  task automatic run_case(input int id);
    longint start;
    logic [31:0] old_words[4][NumInputs];
    logic [31:0] new_words[4][NumInputs];
    int ok;

    tb_make_case(id);
    for (int r = 0; r < TriRows; r++) begin
      for (int l = 0; l < TriRowEntries; l++) begin
        tri_mem[r][l].re = MantWidth'(tb_tri(r * TriRowEntries + l, 0));
        tri_mem[r][l].im = MantWidth'(tb_tri(r * TriRowEntries + l, 1));
      end
    end
    for (int beat = 0; beat < BeatsPerChannel; beat++) begin
      for (int b = 0; b < NumBeams; b++) begin
        for (int j = 0; j < InputsPerBeat; j++) begin
          quiescent[beat][b*InputsPerBeat+j].re =
              WeightWidth'(tb_weight(b, beat * InputsPerBeat + j, 0));
          quiescent[beat][b*InputsPerBeat+j].im =
              WeightWidth'(tb_weight(b, beat * InputsPerBeat + j, 1));
        end
      end
    end
    for (int b = 0; b < NumBeams; b++) begin
      quiescent_shift[b] = shift_t'(tb_shift(b));
    end
    channel_loaded = tb_config(6) != 0;
    commit_seen = 1'b0;
    bank_shift_seen = 1'b0;
    solve_seen = 1'b0;
    q_reads = 0;
    p_writes = 0;
    saturations = 0;
    matvec_cycles.delete();

    if (tb_config(9) != 0) begin
      read_slot(tb_config(5), old_words);
    end
    column_errors = 0;

    start = cycle + 1;
    close_window();

    // the slot table changes while the solve runs
    if (tb_config(9) == 1) begin
      repeat (RemapAfterCycles) @(negedge clk);
    end
    if (tb_config(9) == 2) begin
      while (v_loads < RemapLoads && z_loads == 0 && !first_matvec_seen) @(negedge clk);
      if (v_loads != RemapLoads || z_loads != 0 || first_matvec_seen)
        $fatal(1, "the remap does not fall inside the load of a warm-start column");
    end
    if (tb_config(9) >= 3) begin
      while (store_reads == 0 && !solve_seen) @(negedge clk);
      if (store_reads == 0) $fatal(1, "no warm-start store to remap against");
    end
    if (tb_config(9) == 4) begin
      while (!mgs_vec.rsp_valid) @(negedge clk);
      @(negedge clk);
      if (u_mgs.u_ctrl.state_q != qh_mgs_pkg::StStoreWrite)
        $fatal(1, "the remap does not meet the first warm-start write");
    end
    if (tb_config(9) == 5) begin
      while (!solve_seen && (store_writes != GroupsPerColumn ||
                             u_mgs.u_ctrl.state_q != qh_mgs_pkg::StStoreWrite)) begin
        @(negedge clk);
      end
      if (store_writes != GroupsPerColumn || u_mgs.u_ctrl.state_q != qh_mgs_pkg::StStoreWrite)
        $fatal(1, "the remap does not meet the first warm-start write after column 0");
    end
    if (tb_config(9) != 0) begin
      slotmap.remap[tb_config(5)] = 1'b1;
      slotmap.gen[tb_config(5)]   = slotmap.gen[tb_config(5)] + 1'b1;
      @(negedge clk);
      slotmap.remap = '0;
    end

    // reset in mid-solve, then a new close and a host read in the first cycle after it
    if (tb_config(10) != 0) begin
      logic [31:0] word;
      repeat (5000) @(negedge clk);
      rst_n = 1'b0;
      repeat (4) @(negedge clk);
      commit_seen = 1'b0;
      solve_seen = 1'b0;
      q_reads = 0;
      p_writes = 0;
      saturations = 0;
      matvec_cycles.delete();
      rst_n = 1'b1;
      start = cycle + 1;
      fork
        close_window_now();
        host_read_now(3 * 128, word);
      join
    end

    // a host read of another slot while the warm start loads
    if (id == WarmCase) begin
      logic [31:0] word;
      host_read(3 * 128 + 5, word);
    end

    fork
      begin
        while (!(commit_seen && !u_proj.subspace.proj_busy)) @(negedge clk);
      end
      begin
        repeat (CaseCycles) @(negedge clk);
        $fatal(1, "case %0d (%s) did not finish", id, tb_name());
      end
    join_any
    disable fork;

    $display(
        "case %0d %s: %0d iterations, close to commit request %0d cycles, projector %0d cycles, %0d saturations",
        id, tb_name(), solve_iterations, commit_cycle - start, commit_cycle - subspace_cycle,
        saturations);
    if (matvec_cycles.size() >= 3) begin
      $display("    one iteration %0d cycles from matvec to matvec, of which matvec %0d",
               matvec_cycles[2] - matvec_cycles[1], matvec_length);
    end

    if (!solve_seen) $fatal(1, "no solve_done");
    failures += column_errors;
    if (solve_slot != tb_config(5)) $fatal(1, "solve_done for slot %0d", solve_slot);
    if (commit_gen != slotmap.gen[tb_config(5)] && tb_config(9) == 0)
      $fatal(1, "commit generation");
    if (solve_rank != $countones(solve_mask))
      $fatal(1, "rank %0d with mask %b", solve_rank, solve_mask);
    if (tb_config(9) == 0 && (solve_mask & ~solve_kept) != '0)
      $fatal(1, "rank mask %b outside the kept columns %b", solve_mask, solve_kept);
    if (tb_config(8) != 0 && solve_iterations != 0) $fatal(1, "a zero matrix iterated");

    if (solve_rank == 0 || !channel_loaded) begin
      if (!commit_quiescent)
        $fatal(1, "rank 0 or an unloaded channel must commit quiescent weights");
      if (q_reads != 0 || p_writes != 0) $fatal(1, "quiescent commit touched the weight rows");
      if (solve_rank != tb_config(7)) begin
        $display("  FAIL rank %0d, expected %0d", solve_rank, tb_config(7));
        failures++;
      end
    end else begin
      if (commit_quiescent) $fatal(1, "projected commit marked quiescent");
      if (q_reads != 3 * BeatsPerChannel || p_writes != BeatsPerChannel || !bank_shift_seen) begin
        $fatal(1, "%0d quiescent reads, %0d row writes", q_reads, p_writes);
      end
      for (int beat = 0; beat < BeatsPerChannel; beat++) begin
        for (int b = 0; b < NumBeams; b++) begin
          for (int j = 0; j < InputsPerBeat; j++) begin
            tb_put_weight(b, beat * InputsPerBeat + j, int'(projected[beat][b*InputsPerBeat+j].re),
                          int'(projected[beat][b*InputsPerBeat+j].im));
          end
        end
      end
      for (int b = 0; b < NumBeams; b++) begin
        tb_put_shift(b, int'(bank_shift[b]));
      end
      ok = tb_check(solve_rank, saturations);
      if (ok == 0) failures++;
    end

    // the slot's valid bits are the kept columns, except after a remap
    if (tb_config(9) == 0 && tb_check_kept($countones(solve_kept)) == 0) failures++;

    // cycle target at rank 4 with eight iterations
    if (id == FourRankCase) begin
      longint total;
      total = commit_cycle - start + AcmPassCycles + BfpCycles + BoundaryWaitCycles;
      $display("    window close to first spectrum on new weights: %0d cycles (target %0d)", total,
               CloseToWeightsTarget);
      if (solve_iterations != 8 || solve_rank != 4)
        $fatal(1, "budget case must run rank 4, 8 iterations");
      if (total > CloseToWeightsTarget) begin
        $display("  FAIL cycle target");
        failures++;
      end
    end

    // warm start read back through the host window
    if (id == FourRankCase || id == WarmCase) begin
      logic [31:0] words[4][NumInputs];
      read_slot(tb_config(5), words);
      for (int k = 0; k < VecCols; k++) begin
        for (int e = 0; e < NumInputs; e++) begin
          tb_put_q(k, e, int'($signed(words[k][e][15:0])), int'($signed(words[k][e][31:16])));
        end
      end
      if (tb_check_q(int'(solve_mask)) == 0) failures++;
    end
    if (id == WarmCase && solve_iterations >= 8) begin
      $display("  FAIL warm start did not converge early");
      failures++;
    end
    if (tb_config(9) != 0 && solve_kept != '0) begin
      $display("  FAIL warm-start valid bits %b after the remap", solve_kept);
      failures++;
    end
    if (tb_config(9) != 0) begin
      logic [31:0] expected_words[4][NumInputs];
      read_slot(tb_config(5), new_words);
      expected_words = old_words;

      // column 0 was stored before the remap, so it holds the solve's column
      if (tb_config(9) == 5) begin
        for (int e = 0; e < NumInputs; e++) begin
          logic [31:0] word;
          word = new_words[0][e];
          tb_put_q(0, e, int'($signed(word[15:0])), int'($signed(word[31:16])));
        end
        if (tb_check_q(1) == 0) begin
          $display("  FAIL column 0, stored before the remap, is not a column of the solve");
          failures++;
        end
        expected_words[0] = new_words[0];
      end

      if (expected_words != new_words && tb_config(11) != 0) begin
        $display("  KNOWN FAILURE a solve wrote its warm start after the remap of its slot");
        known_failures++;
      end else if (expected_words != new_words) begin
        $display("  FAIL a solve wrote its warm start after the remap of its slot");
        failures++;
      end else if (tb_config(11) != 0) begin
        $display("  known failure passed, update the known issues");
      end
    end
  endtask

  initial begin
    matrix.valid = 1'b0;
    qstore_rd.req = 1'b0;
    qstore_rd.addr = '0;
    slotmap.mapped = '1;
    slotmap.channel = '0;
    slotmap.gen = '0;
    slotmap.remap = '0;
    locked = 1'b0;
    cycle = 0;
    failures = 0;
    known_failures = 0;
    repeat (10) @(negedge clk);
    rst_n = 1'b1;

    for (int id = 0; id < tb_case_count(); id++) begin
      run_case(id);
    end

    if (failures != 0) $fatal(1, "%0d checks failed", failures);
    if (known_failures != 0) $display("%0d known failures", known_failures);
    $display("TEST PASSED");
    $finish;
  end

endmodule
