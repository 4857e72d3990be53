module tb_qh_wstore_edges;
  import qh_pkg::*;

  localparam int StageBeats = NumBeams * NumInputs / 2 + 1;
  localparam int Slot = 3;
  localparam channel_t ChannelA = 8'd5;
  localparam channel_t ChannelB = 8'd9;
  localparam channel_t ChannelC = 8'd20;
  localparam int SosRun = 200;

  `include "tb_qh_wstore_dut.svh"

  int cycle;

  always @(posedge clk) cycle <= cycle + 1;

  // expected weight responses, checked at the falling edge of their cycle

  typedef struct {
    int due;
    bit check_data;
    weight_row_t row;
    shift_word_t shift;
    bit loaded;
  } expect_t;

  expect_t expect_q[$];
  int n_checked;

  always @(negedge clk) begin
    if (rst_n) begin
      if (expect_q.size() != 0 && expect_q[0].due == cycle) begin
        if (wread.rvalid !== 1'b1) $fatal(1, "cycle %0d: weight response missing", cycle);
        if (wread.loaded !== expect_q[0].loaded) begin
          $fatal(1, "cycle %0d: loaded %0d, expected %0d", cycle, wread.loaded, expect_q[0].loaded);
        end
        if (expect_q[0].check_data &&
            (wread.row !== expect_q[0].row || wread.shift !== expect_q[0].shift)) begin
          $fatal(1, "cycle %0d: weight row or shift wrong", cycle);
        end
        void'(expect_q.pop_front());
        n_checked++;
      end else if (wread.rvalid !== 1'b0) begin
        $fatal(1, "cycle %0d: weight response without a read", cycle);
      end
    end
  end

  // weight sets in host order, with ignored bits set

  function automatic logic [31:0] weight_word(int set, int word);
    return {4'ha, 12'((set * 37 + word * 5) ^ 12'h5a5), 4'h5, 12'((set * 11 + word * 3) ^ 12'h3c3)};
  endfunction

  function automatic shift_word_t shift_of(int set);
    return 32'h1234_5670 + 32'(set);
  endfunction

  function automatic weight_row_t set_row(int set, int beat);
    weight_row_t row;
    logic [31:0] word;
    for (int b = 0; b < NumBeams; b++) begin
      for (int j = 0; j < InputsPerBeat; j++) begin
        word = weight_word(set, b * NumInputs + InputsPerBeat * beat + j);
        row[InputsPerBeat*b+j].re = word[11:0];
        row[InputsPerBeat*b+j].im = word[27:16];
      end
    end
    return row;
  endfunction

  function automatic weight_row_t projected_row(int tag, int beat);
    weight_row_t row;
    for (int w = 0; w < WeightsPerRow; w++) row[w] = weight_t'(tag * 977 + beat * 131 + w * 7);
    return row;
  endfunction

  // inputs change just after the rising edge and outputs are read at the falling edge

  task automatic next();
    @(posedge clk);
    #1;
    wread.req = 0;
    wread.sos = 0;
    slotmap.remap = '0;
    wproj.unlock = 0;
    wproj.bshift_wr = 0;
    wproj.commit_req = 0;
    revert.revert = '0;
    wload.st_wr = 0;
    wload.group_req = 0;
    hostrd.req = 0;
  endtask

  task automatic observe();
    @(negedge clk);
  endtask

  task automatic idle(int count);
    repeat (count) next();
  endtask

  task automatic fail(string what);
    $fatal(1, "cycle %0d: %s", cycle, what);
  endtask

  // weight read driven in this cycle, with its expected response

  task automatic read(channel_t channel, int beat, bit sos, bit check_data, weight_row_t row,
                      shift_word_t shift, bit loaded);
    expect_t e;
    wread.req = 1;
    wread.channel = channel;
    wread.beat = beat_t'(beat);
    wread.sos = sos;
    wread.slot_hit = slotmap.mapped[Slot] && slotmap.channel[Slot] == channel;
    wread.slot = slot_t'(Slot);
    e.due = cycle + WeightReadLatency;
    e.check_data = check_data;
    e.row = row;
    e.shift = shift;
    e.loaded = loaded;
    expect_q.push_back(e);
  endtask

  task automatic read_quiescent(channel_t channel, int beat, bit sos, int set);
    read(channel, beat, sos, 1, set_row(set, beat), shift_of(set), 1);
  endtask

  // boundary on a channel without a slot, so only the bank bits matter
  task automatic boundary();
    read(ChannelC, 0, 1, 0, '0, '0, 0);
  endtask

  task automatic stage(int set);
    for (int k = 0; k < StageBeats; k++) begin
      next();
      wload.st_wr = 1;
      wload.st_index = 8'(k);
      if (k == StageBeats - 1) begin
        wload.st_data = {32'hdead_beef, shift_of(set)};
      end else begin
        wload.st_data = {weight_word(set, 2 * k + 1), weight_word(set, 2 * k)};
      end
    end
  endtask

  task automatic wait_group_done(int limit);
    for (int i = 0; i < limit; i++) begin
      observe();
      if (csr.group_done) return;
      next();
    end
    fail("group never completed");
  endtask

  task automatic load(channel_t channel, int set);
    stage(set);
    next();
    wload.group_req = 1;
    wload.group_channel = channel;
    wait_group_done(50);
  endtask

  // idle-bank rows and shift word of the slot, tagged so that banks differ
  task automatic write_idle_bank(int tag);
    for (int beat = 0; beat < BeatsPerChannel; beat++) begin
      next();
      wproj.p_req   = 1;
      wproj.p_slot  = slot_t'(Slot);
      wproj.p_beat  = beat_t'(beat);
      wproj.p_wdata = projected_row(tag, beat);
      observe();
      if (!wproj.p_gnt) fail("projector write not granted in a free cycle");
    end
    next();
    wproj.p_req = 0;
    wproj.bshift_wr = 1;
    wproj.bshift_slot = slot_t'(Slot);
    wproj.bshift_data = shift_of(1000 + tag);
  endtask

  task automatic expect_bits(bit use_projected, bit active_bank, string when);
    if (revert.use_projected[Slot] !== use_projected || revert.active_bank[Slot] !== active_bank) begin
      $fatal(1, "cycle %0d: %s: use_projected %0d active_bank %0d, expected %0d %0d", cycle, when,
             revert.use_projected[Slot], revert.active_bank[Slot], use_projected, active_bank);
    end
  endtask

  task automatic expect_commit_done(bit applied, string when);
    observe();
    if (wproj.commit_done !== 1'b1 || wproj.commit_applied !== applied ||
        csr.commit_applied !== applied || csr.commit_discarded !== !applied) begin
      $fatal(1, "cycle %0d: %s: commit outcome wrong, expected applied %0d", cycle, when, applied);
    end
  endtask

  task automatic expect_no_commit_done(string when);
    observe();
    if (wproj.commit_done !== 1'b0 || csr.commit_applied !== 1'b0 || csr.commit_discarded !== 1'b0) begin
      fail({when, ": commit decided too early"});
    end
  endtask

  task automatic commit(gen_t gen, bit quiescent);
    wproj.commit_req = 1;
    wproj.commit_slot = slot_t'(Slot);
    wproj.commit_gen = gen;
    wproj.commit_quiescent = quiescent;
  endtask

  task automatic host_read(logic [31:0] addr, logic [31:0] expected, int limit);
    int start;
    hostrd.req = 1;
    hostrd.addr = addr[WstoreHostAddrWidth-1:0];
    start = cycle;
    for (int i = 0; i < limit; i++) begin
      next();
      observe();
      if (hostrd.rvalid) begin
        if (cycle - start < 3) fail("host read answered in under three cycles");
        if (hostrd.rdata !== expected) begin
          $fatal(1, "cycle %0d: host read of %h returned %h, expected %h", cycle, addr,
                 hostrd.rdata, expected);
        end
        return;
      end
    end
    fail("host read never answered");
  endtask

  function automatic logic [31:0] host_weight(int set, int beam, int input_index);
    logic [31:0] word;
    word = weight_word(set, beam * NumInputs + input_index);
    return {{4{word[27]}}, word[27:16], {4{word[11]}}, word[11:0]};
  endfunction

  task automatic apply_reset(int count);
    next();
    rst_n = 0;
    expect_q.delete();
    repeat (count) next();
    rst_n = 1;
  endtask

  int   start;
  bit   held;
  int   waited;
  gen_t gen;

  initial begin
    rst_n = 0;
    wread.req = 0;
    wread.sos = 0;
    wread.channel = '0;
    wread.beat = '0;
    wread.slot_hit = 0;
    wread.slot = '0;
    wproj.lock_req = 0;
    wproj.q_req = 0;
    wproj.p_req = 0;
    revert.solve_remapped = 0;
    gen = 8'd7;
    for (int s = 0; s < NumSlots; s++) begin
      slotmap.mapped[s] = 0;
      slotmap.channel[s] = '0;
      slotmap.gen[s] = '0;
    end
    slotmap.mapped[Slot] = 1;
    slotmap.channel[Slot] = ChannelA;
    slotmap.gen[Slot] = gen;
    next();
    repeat (3) next();
    rst_n = 1;

    // channels loaded with known sets
    load(ChannelA, 1);
    load(ChannelB, 2);
    boundary();
    idle(4);
    observe();
    expect_bits(0, 0, "after reset");

    // a commit requested in a boundary cycle waits for the next boundary
    write_idle_bank(1);
    next();
    boundary();
    commit(gen, 0);
    next();
    expect_no_commit_done("commit in the boundary cycle");
    expect_bits(0, 0, "boundary of the request");
    idle(3);
    boundary();
    next();
    expect_commit_done(1, "next boundary");
    expect_bits(1, 1, "after the applied commit");
    next();
    read(ChannelA, 0, 0, 1, projected_row(1, 0), shift_of(1001), 1);
    next();
    read(ChannelA, 1, 0, 1, projected_row(1, 1), shift_of(1001), 1);
    idle(4);

    // a commit requested just before a boundary applies there, and the sos beat reads the new bank
    write_idle_bank(2);
    next();
    commit(gen, 0);
    next();
    read(ChannelA, 0, 1, 1, projected_row(2, 0), shift_of(1002), 1);
    next();
    expect_commit_done(1, "boundary after the request");
    expect_bits(1, 0, "second commit");
    idle(4);

    // a quiescent commit clears use-projected and keeps the bank
    next();
    commit(gen, 1);
    next();
    boundary();
    next();
    expect_commit_done(1, "quiescent commit");
    expect_bits(0, 0, "quiescent commit");
    next();
    read_quiescent(ChannelA, 2, 0, 1);
    idle(4);

    // a revert in a boundary cycle waits for the next boundary
    write_idle_bank(3);
    next();
    commit(gen, 0);
    next();
    boundary();
    next();
    expect_commit_done(1, "commit before reverts");
    expect_bits(1, 1, "commit before reverts");
    idle(2);
    boundary();
    revert.revert[Slot] = 1;
    next();
    observe();
    expect_bits(1, 1, "revert in the boundary cycle");
    idle(2);
    boundary();
    next();
    observe();
    expect_bits(0, 1, "revert at the next boundary");
    idle(2);

    // commit and revert of the slot in one cycle
    write_idle_bank(4);
    next();
    commit(gen, 0);
    revert.revert[Slot] = 1;
    next();
    boundary();
    next();
    expect_commit_done(1, "commit with revert");
    expect_bits(0, 0, "commit with revert");
    idle(2);

    // remap and commit at one boundary
    write_idle_bank(5);
    next();
    commit(gen, 0);
    next();
    gen = gen + 1'b1;
    slotmap.gen[Slot] = gen;
    boundary();
    slotmap.remap[Slot] = 1;
    next();
    expect_commit_done(0, "remap and commit");
    expect_bits(0, 0, "remap and commit");
    idle(2);

    // a slot remapped 256 times since its close has its old generation back
    next();
    revert.solve_remapped = 1;
    commit(gen, 0);
    next();
    boundary();
    next();
    expect_commit_done(0, "commit after 256 remaps");
    expect_bits(0, 0, "commit after 256 remaps");
    next();
    revert.solve_remapped = 0;
    idle(2);

    // a group does not start inside its channel and starts in the cycle of beat 3
    stage(3);
    next();
    wload.group_req = 1;
    wload.group_channel = ChannelB;
    next();
    read_quiescent(ChannelB, 0, 0, 2);
    next();
    read_quiescent(ChannelB, 1, 0, 2);
    next();
    read_quiescent(ChannelB, 2, 0, 2);
    for (int i = 0; i < 20; i++) begin
      next();
      observe();
      if (csr.group_done || u_dut.group_active) fail("group started inside its channel");
    end
    next();
    read_quiescent(ChannelB, 3, 0, 2);
    observe();
    if (!u_dut.group_start) fail("group did not start with beat 3 of its channel");
    next();
    read_quiescent(ChannelB, 0, 0, 3);
    next();
    read_quiescent(ChannelB, 1, 0, 3);
    wait_group_done(20);
    next();
    read_quiescent(ChannelB, 2, 0, 3);
    next();
    read_quiescent(ChannelB, 3, 0, 3);
    idle(4);

    // a lock taken in the cycle a waiting group could start holds the group back until unlock
    stage(4);
    next();
    read_quiescent(ChannelB, 0, 0, 3);
    wload.group_req = 1;
    wload.group_channel = ChannelB;
    next();
    read_quiescent(ChannelB, 1, 0, 3);
    next();
    read_quiescent(ChannelB, 2, 0, 3);
    idle(3);
    observe();
    if (u_dut.group_active) fail("group started inside its channel");
    next();
    read_quiescent(ChannelB, 3, 0, 3);
    wproj.lock_req = 1;
    wproj.lock_channel = ChannelB;
    start = cycle;
    #1;
    if (u_dut.group_start) fail("group started in the cycle its lock was taken");
    for (int i = 0; i < 20; i++) begin
      next();
      observe();
      if (u_dut.group_active) fail("group started against a lock request");
      if (wproj.lock_gnt) break;
    end
    if (!wproj.lock_gnt) fail("lock never granted");
    if (cycle - start < 2) fail("lock granted in under two cycles");
    if (wproj.lock_shift !== shift_of(3) || wproj.lock_loaded !== 1'b1)
      fail("lock shift or loaded");
    // quiescent read in the grant cycle
    wproj.q_req  = 1;
    wproj.q_beat = 2'd1;
    #1;
    if (!wproj.q_gnt) fail("quiescent read not granted in a free cycle");
    next();
    wproj.lock_req = 0;
    wproj.q_req = 0;
    observe();
    if (!wproj.q_rvalid || wproj.q_rdata !== set_row(3, 1)) fail("quiescent read data");
    idle(10);
    observe();
    if (u_dut.group_active || csr.group_done) fail("group started while the lock was held");
    next();
    wproj.unlock = 1;
    observe();
    if (u_dut.group_start) fail("group started in the unlock cycle");
    next();
    observe();
    if (!u_dut.group_start) fail("group did not start in the cycle after unlock");

    // a lock requested while the group is active waits for its completion and sees the new set
    next();
    wproj.lock_req = 1;
    wproj.lock_channel = ChannelB;
    wait_group_done(20);
    for (int i = 0; i < 10; i++) begin
      if (wproj.lock_gnt) break;
      next();
      observe();
    end
    if (!wproj.lock_gnt) fail("lock after the group never granted");
    if (wproj.lock_shift !== shift_of(4)) fail("lock after the group: old shift word");
    next();
    wproj.lock_req = 0;
    next();
    wproj.unlock = 1;
    idle(3);

    // back-to-back host reads, the second issued in the cycle of the first rvalid
    next();
    host_read(32'h0000_0000 + 32'({ChannelA, 8'h47}), host_weight(1, 2, 7), 20);
    host_read(32'h0001_4000 + 32'(ChannelB), shift_of(4), 20);
    next();
    host_read(32'h0001_4100 + 32'(NumSlots + Slot), shift_of(1005), 20);
    next();
    host_read(32'h0001_4140, '0, 20);
    next();

    // every port accepts in the first cycle after reset
    apply_reset(2);
    observe();
    if (wload.busy) fail("busy in the first cycle after reset");
    gen = gen + 1'b1;
    slotmap.gen[Slot] = gen;
    read(ChannelA, 0, 1, 1, set_row(1, 0), shift_of(1), 0);
    wproj.lock_req = 1;
    wproj.lock_channel = ChannelC;
    commit(gen, 0);
    wload.st_wr = 1;
    wload.st_index = 8'(StageBeats - 1);
    wload.st_data = {32'h0, shift_of(9)};
    hostrd.req = 1;
    hostrd.addr = 17'h1_4000 + 17'(ChannelA);
    start = cycle;
    held = 0;
    for (int i = 0; i < 10; i++) begin
      next();
      if (held) wproj.lock_req = 0;
      observe();
      if (wproj.lock_gnt) begin
        held = 1;
        if (wproj.lock_loaded !== 1'b0) fail("channel loaded after reset");
      end
      if (hostrd.rvalid && hostrd.rdata !== shift_of(1)) fail("host read after reset");
    end
    if (!held) fail("lock not granted after reset");
    next();
    wproj.unlock = 1;
    next();
    boundary();
    next();
    expect_commit_done(1, "commit in the first cycle after reset");
    expect_bits(1, 1, "commit after reset");
    idle(4);

    // a sos in every cycle holds the shift table, so the lock read waits for the run to end
    next();
    wproj.lock_req = 1;
    wproj.lock_channel = ChannelB;
    start = cycle;
    held = 0;
    for (int i = 0; i < SosRun; i++) begin
      read(8'd0, 0, 1, 0, '0, '0, 0);
      observe();
      if (wproj.lock_gnt) begin
        held = 1;
        break;
      end
      next();
    end
    $display("lock request under a sos in every cycle: %s after %0d cycles",
             held ? "granted" : "not granted", cycle - start);
    if (!held) begin
      for (waited = 1; waited <= 4; waited++) begin
        next();
        observe();
        if (wproj.lock_gnt) begin
          held = 1;
          break;
        end
      end
      if (!held) fail("lock not granted once the sos run ended");
      $display("lock granted %0d cycles after the cycle of the last sos", waited + 1);
    end
    next();
    wproj.lock_req = 0;
    next();
    wproj.unlock = 1;
    idle(6);

    if (expect_q.size() != 0) fail("weight responses outstanding");
    $display("weight responses checked %0d", n_checked);
    $display("TEST PASSED");
    $finish;
  end

endmodule
