module tb_qh_wstore;
  import qh_pkg::*;

  localparam int Cycles = 1000000;
  localparam int HotChannels = 20;
  localparam int StageBeats = NumBeams * NumInputs / 2 + 1;
  localparam int Watchdog = 20000;
  localparam logic [31:0] ProjectedBase = 32'h10000;
  localparam logic [31:0] ShiftBase = 32'h14000;
  localparam logic [31:0] BankShiftBase = 32'h14100;
  localparam logic [31:0] WindowEnd = 32'h14140;

  `include "tb_qh_wstore_dut.svh"

  // reference state

  // quiescent weights by (channel, beam, input), as the host wrote them
  weight_t qweight[NumChannels][NumBeams][NumInputs];
  shift_word_t qshift[NumChannels];
  bit qknown[NumChannels];
  bit loaded_m[NumChannels];

  weight_row_t prow[2][NumSlots][BeatsPerChannel];
  bit pknown[2][NumSlots][BeatsPerChannel];
  shift_word_t bshift_m[2][NumSlots];
  bit bknown[2][NumSlots];

  bit use_m[NumSlots];
  bit bank_m[NumSlots];
  bit revert_pend[NumSlots];

  bit commit_valid;
  int commit_slot;
  gen_t commit_gen;
  bit commit_quiescent;
  int commit_done_due;
  bit commit_done_applied;
  bit commit_revert_same_cycle;
  bit commit_bank_after;

  bit mapped_m[NumSlots];
  channel_t chan_m[NumSlots];
  gen_t gen_m[NumSlots];
  int slot_of[NumChannels];
  logic [NumSlots-1:0] remap_now;

  // group in flight: the new weight set
  bit window_open;
  channel_t window_channel;
  weight_t window_weight[NumBeams][NumInputs];
  shift_word_t window_shift;
  bit window_new_seen;
  int group_req_cycle;

  // staging as the dma wrote it
  logic [31:0] stage_word[NumBeams*NumInputs];
  logic [31:0] stage_shift_word;

  // expected weight reads

  typedef struct {
    int due;
    int visit;
    channel_t channel;
    bit projected;
    weight_row_t row_old;
    shift_word_t shift_old;
    bit loaded_old;
    bit has_new;
    weight_row_t row_new;
    shift_word_t shift_new;
    bit data_known;
  } expect_t;

  expect_t expect_q[$];
  int visit_choice[int];
  int visit_id;
  channel_t prev_channel;
  bit prev_valid;
  int prev_beat;

  // coverage
  int n_reads;
  int n_projected_reads;
  int n_new_in_window;
  int n_old_in_window;
  int n_groups;
  int n_groups_locked_wait;
  int n_commit_applied;
  int n_commit_discarded;
  int n_commit_quiescent;
  int n_remap_commit;
  int n_commit_void;
  int n_reverts_applied;
  int n_revert_commit;
  int n_revert_commit_cycle;
  int n_host[5];
  int n_lock;
  int n_q_reads;
  int n_resets;
  int n_staged_rows;
  int n_staged_shift;

  int cycle;

  function automatic weight_t weight_of_word(logic [31:0] word);
    weight_t weight;
    weight.re = word[11:0];
    weight.im = word[27:16];
    return weight;
  endfunction

  // row {channel, beat}: weight (b, 8 beat + j) at position 8b + j
  function automatic weight_row_t quiescent_row(int channel, int beat);
    weight_row_t row;
    for (int b = 0; b < NumBeams; b++) begin
      for (int j = 0; j < InputsPerBeat; j++) begin
        row[8*b+j] = qweight[channel][b][8*beat+j];
      end
    end
    return row;
  endfunction

  function automatic weight_row_t window_row(int beat);
    weight_row_t row;
    for (int b = 0; b < NumBeams; b++) begin
      for (int j = 0; j < InputsPerBeat; j++) begin
        row[8*b+j] = window_weight[b][8*beat+j];
      end
    end
    return row;
  endfunction

  function automatic logic [31:0] host_word(weight_t weight);
    return {{4{weight.im[11]}}, weight.im, {4{weight.re[11]}}, weight.re};
  endfunction

  // expected host word; known is cleared where the store holds leftover data
  function automatic logic [31:0] host_expect(logic [31:0] addr, output bit known);
    int channel;
    int beam;
    int input_index;
    int bank;
    int slot;
    weight_row_t row;
    known = 1;
    beam = addr[7:5];
    input_index = addr[4:0];
    if (addr < ProjectedBase) begin
      channel = addr[15:8];
      known   = qknown[channel];
      return host_word(qweight[channel][beam][input_index]);
    end else if (addr < ShiftBase) begin
      bank  = addr[13];
      slot  = addr[12:8];
      known = pknown[bank][slot][input_index/8];
      row   = prow[bank][slot][input_index/8];
      return host_word(row[8*beam+input_index%8]);
    end else if (addr < BankShiftBase) begin
      known = qknown[addr[7:0]];
      return qshift[addr[7:0]];
    end else if (addr < WindowEnd) begin
      known = bknown[addr[5]][addr[4:0]];
      return bshift_m[addr[5]][addr[4:0]];
    end
    return '0;
  endfunction

  function automatic int host_region(logic [31:0] addr);
    if (addr < ProjectedBase) return 0;
    if (addr < ShiftBase) return 1;
    if (addr < BankShiftBase) return 2;
    if (addr < WindowEnd) return 3;
    return 4;
  endfunction

  // stimulus state

  channel_t hot[HotChannels];
  channel_t stream_channel[$];
  beat_t stream_beat[$];
  bit spectrum_start;
  int gap_percent;

  typedef enum int {
    ProjIdle,
    ProjLock,
    ProjRead,
    ProjWrite,
    ProjShift,
    ProjCommit,
    ProjWait
  } proj_state_e;

  proj_state_e proj_state;
  int proj_wait;
  channel_t proj_channel;
  int proj_slot;
  bit proj_locked;
  int proj_reads;
  bit proj_burst;
  int proj_beat;
  bit proj_quiescent;
  int proj_req_cycle;
  bit q_gnt_last;
  beat_t q_beat_last;

  typedef enum int {
    DmaIdle,
    DmaStage,
    DmaGroup,
    DmaWait
  } dma_state_e;

  dma_state_e dma_state;
  int dma_wait;
  bit stage_done[StageBeats];
  int stage_left;

  bit host_busy;
  logic [31:0] host_addr;
  logic [31:0] host_old;
  bit host_old_known;
  int host_req_cycle;

  int reset_left;
  bit group_outstanding;
  bit lock_gnt_seen;
  bit q_gnt_seen;
  bit p_gnt_seen;

  function automatic channel_t pick_channel();
    if ($urandom_range(99) < 80) return hot[$urandom_range(HotChannels-1)];
    return channel_t'($urandom_range(NumChannels - 1));
  endfunction

  function automatic bit channel_mapped(channel_t channel);
    return slot_of[channel] >= 0;
  endfunction

  // checks

  function automatic bit response_matches(expect_t e, bit use_new);
    bit loaded;
    weight_row_t row;
    shift_word_t shift;
    loaded = use_new ? 1'b1 : e.loaded_old;
    if (wread.loaded !== loaded) return 0;
    if (e.projected) begin
      if (e.data_known && (wread.row !== e.row_old || wread.shift !== e.shift_old)) return 0;
      return 1;
    end
    // a read that already sees the new weights also reports them loaded
    if (!loaded) return !(e.has_new && wread.row === e.row_new && wread.shift === e.shift_new);
    row   = use_new ? e.row_new : e.row_old;
    shift = use_new ? e.shift_new : e.shift_old;
    return wread.row === row && wread.shift === shift;
  endfunction

  task automatic check_read();
    expect_t e;
    bit old_ok;
    bit new_ok;
    if (expect_q.size() != 0 && expect_q[0].due == cycle) begin
      e = expect_q.pop_front();
      if (wread.rvalid !== 1'b1) begin
        $fatal(1, "cycle %0d: no weight response for channel %0d", cycle, e.channel);
      end
      old_ok = response_matches(e, 0);
      new_ok = e.has_new && response_matches(e, 1);
      if (!old_ok && !new_ok) begin
        $display(
            "loaded old %0d, has new %0d, row old %0d new %0d, shift %h old %h new %h, visit %0d",
            e.loaded_old, e.has_new, wread.row === e.row_old, wread.row === e.row_new, wread.shift,
            e.shift_old, e.shift_new, e.visit);
        $fatal(1, "cycle %0d: channel %0d %s read: row, shift or loaded wrong (loaded %0d)", cycle,
               e.channel, e.projected ? "projected" : "quiescent", wread.loaded);
      end
      if (e.has_new) begin
        // all beats of one visit agree, and once new always new
        if (old_ok != new_ok) begin
          if (visit_choice.exists(e.visit) && visit_choice[e.visit] != (new_ok ? 2 : 1)) begin
            $fatal(1, "cycle %0d: channel %0d mixes old and new weights in one spectrum", cycle,
                   e.channel);
          end
          visit_choice[e.visit] = new_ok ? 2 : 1;
          if (new_ok) begin
            window_new_seen = 1;
            n_new_in_window++;
          end else begin
            if (window_new_seen && window_channel == e.channel) begin
              $fatal(1, "cycle %0d: channel %0d went back to old weights", cycle, e.channel);
            end
            n_old_in_window++;
          end
        end
      end
      n_reads++;
      if (e.projected) n_projected_reads++;
    end else if (wread.rvalid !== 1'b0) begin
      $fatal(1, "cycle %0d: weight response without a request", cycle);
    end
  endtask

  task automatic model_reset();
    for (int c = 0; c < NumChannels; c++) loaded_m[c] = 0;
    for (int s = 0; s < NumSlots; s++) begin
      use_m[s] = 0;
      bank_m[s] = 0;
      revert_pend[s] = 0;
    end
    commit_valid = 0;
    commit_done_due = -1;
    commit_revert_same_cycle = 0;
    // a group cut by reset leaves its channel part written
    if (window_open) qknown[window_channel] = 0;
    window_open = 0;
    expect_q.delete();
    prev_valid = 0;
    proj_state = ProjIdle;
    proj_locked = 0;
    proj_wait = $urandom_range(20);
    q_gnt_last = 0;
    dma_state = DmaIdle;
    dma_wait = $urandom_range(20);
    host_busy = 0;
    group_outstanding = 0;
    stream_channel.delete();
    stream_beat.delete();
  endtask

  task automatic drive_idle();
    wread.req = 0;
    wread.sos = 0;
    wproj.lock_req = 0;
    wproj.unlock = 0;
    wproj.q_req = 0;
    wproj.p_req = 0;
    wproj.bshift_wr = 0;
    wproj.commit_req = 0;
    revert.revert = '0;
    revert.solve_remapped = 0;
    wload.st_wr = 0;
    wload.group_req = 0;
    hostrd.req = 0;
    slotmap.remap = '0;
  endtask

  // boundary: remap, then the pending commit, then reverts

  task automatic apply_boundary();
    for (int s = 0; s < NumSlots; s++) begin
      if (remap_now[s]) use_m[s] = 0;
    end
    if (commit_valid) begin
      commit_done_due = cycle + 1;
      commit_done_applied = gen_m[commit_slot] == commit_gen && !remap_now[commit_slot] &&
          !revert.solve_remapped;
      if (remap_now[commit_slot]) n_remap_commit++;
      if (gen_m[commit_slot] == commit_gen && revert.solve_remapped) n_commit_void++;
      if (commit_done_applied) begin
        if (commit_quiescent) begin
          use_m[commit_slot] = 0;
          n_commit_quiescent++;
        end else begin
          bank_m[commit_slot] = !bank_m[commit_slot];
          use_m[commit_slot]  = 1;
        end
        n_commit_applied++;
      end else begin
        n_commit_discarded++;
      end
      commit_valid = 0;
    end
    for (int s = 0; s < NumSlots; s++) begin
      if (revert_pend[s]) begin
        if (use_m[s]) n_reverts_applied++;
        if (commit_done_due == cycle + 1 && s == commit_slot) n_revert_commit++;
        use_m[s] = 0;
        revert_pend[s] = 0;
      end
    end
  endtask

  task automatic take_request();
    expect_t e;
    int channel;
    int beat;
    int slot;
    bit projected;
    int bank;
    channel = wread.channel;
    beat = wread.beat;
    if (wread.sos) apply_boundary();
    if (!prev_valid || channel != prev_channel || prev_beat == BeatsPerChannel - 1) visit_id++;
    prev_valid = 1;
    prev_channel = channel_t'(channel);
    prev_beat = beat;
    slot = wread.slot;
    projected = wread.slot_hit && use_m[slot];
    bank = bank_m[slot];
    e.due = cycle + WeightReadLatency;
    e.visit = visit_id;
    e.channel = channel_t'(channel);
    e.projected = projected;
    e.loaded_old = loaded_m[channel];
    e.has_new = window_open && window_channel == channel;
    if (projected) begin
      e.row_old = prow[bank][slot][beat];
      e.shift_old = bshift_m[bank][slot];
      e.data_known = pknown[bank][slot][beat] && bknown[bank][slot];
    end else begin
      e.row_old = quiescent_row(channel, beat);
      e.shift_old = qshift[channel];
      e.data_known = qknown[channel];
      if (loaded_m[channel] && !qknown[channel]) begin
        $fatal(1, "testbench: loaded channel %0d without known weights", channel);
      end
    end
    if (e.has_new) begin
      e.row_new   = window_row(beat);
      e.shift_new = window_shift;
    end
    expect_q.push_back(e);
  endtask

  // weight-read stream

  task automatic push_channel(channel_t channel);
    for (int beat = 0; beat < BeatsPerChannel; beat++) begin
      stream_channel.push_back(channel);
      stream_beat.push_back(beat_t'(beat));
    end
  endtask

  task automatic new_spectrum();
    int count;
    bit used[NumChannels];
    channel_t focus;
    channel_t others[3];
    int fixed_beat;
    stream_channel.delete();
    stream_beat.delete();
    focus = window_open ? window_channel : proj_channel;
    if ($urandom_range(99) < 3) begin
      for (int c = 0; c < NumChannels; c++) push_channel(channel_t'(c));
    end else if ($urandom_range(99) < 15 && (window_open || proj_locked)) begin
      // one channel over and over, so reads land while its group is in flight
      count = $urandom_range(12, 4);
      for (int i = 0; i < count; i++) push_channel(focus);
    end else if ($urandom_range(99) < 20) begin
      // beats in any order over a few channels, which keeps the shift table busy
      others[0] = focus;
      others[1] = pick_channel();
      others[2] = pick_channel();
      count = $urandom_range(60, 20);
      fixed_beat = $urandom_range(BeatsPerChannel * 2 - 1);
      for (int i = 0; i < count; i++) begin
        stream_channel.push_back(others[$urandom_range(2)]);
        // one beat index throughout keeps one ram busy and holds a group active
        if (fixed_beat < BeatsPerChannel) begin
          stream_beat.push_back(beat_t'(fixed_beat));
        end else begin
          stream_beat.push_back(beat_t'($urandom_range(BeatsPerChannel - 1)));
        end
      end
    end else begin
      for (int c = 0; c < NumChannels; c++) used[c] = 0;
      count = $urandom_range(24, 4);
      for (int i = 0; i < count; i++) used[pick_channel()] = 1;
      if (window_open) used[window_channel] = 1;
      if (proj_locked || proj_state == ProjLock) used[proj_channel] = 1;
      for (int c = 0; c < NumChannels; c++) begin
        if (used[c]) push_channel(channel_t'(c));
      end
    end
    spectrum_start = 1;
    case ($urandom_range(
        3
    ))
      0: gap_percent = 0;
      1: gap_percent = 10;
      2: gap_percent = 33;
      default: gap_percent = 70;
    endcase
  endtask

  // new table at the sos beat; a remap bumps the generation
  task automatic remap_slots();
    int count;
    int slot;
    channel_t channel;
    remap_now = '0;
    count = $urandom_range(99) < 10 ? $urandom_range(3, 1) : 0;
    if (commit_valid && $urandom_range(99) < 10) begin
      remap_now[commit_slot] = 1;
    end
    for (int i = 0; i < count; i++) begin
      remap_now[$urandom_range(NumSlots-1)] = 1;
    end
    for (int s = 0; s < NumSlots; s++) begin
      if (remap_now[s]) begin
        if (mapped_m[s]) begin
          slot_of[chan_m[s]] = -1;
          mapped_m[s] = 0;
        end
        if ($urandom_range(99) < 75) begin
          channel = pick_channel();
          if (!channel_mapped(channel)) begin
            mapped_m[s] = 1;
            chan_m[s] = channel;
            slot_of[channel] = s;
          end
        end
        gen_m[s] = gen_m[s] + 1'b1;
      end
    end
  endtask

  task automatic drive_read();
    channel_t channel;
    wread.req = 0;
    wread.sos = 0;
    slotmap.remap = '0;
    if ($urandom_range(99) < gap_percent) return;
    if (stream_channel.size() == 0) new_spectrum();
    channel = stream_channel.pop_front();
    wread.req = 1;
    wread.channel = channel;
    wread.beat = stream_beat.pop_front();
    wread.sos = spectrum_start;
    if (spectrum_start) begin
      remap_slots();
      slotmap.remap = remap_now;
    end
    spectrum_start = 0;
    for (int s = 0; s < NumSlots; s++) begin
      slotmap.mapped[s] = mapped_m[s];
      slotmap.channel[s] = chan_m[s];
      slotmap.gen[s] = gen_m[s];
    end
    wread.slot_hit = channel_mapped(channel);
    wread.slot = channel_mapped(channel) ? slot_t'(slot_of[channel]) : slot_t'($urandom());
    if ($urandom_range(999) < 3) begin
      // framing abort: the rest of the spectrum never comes
      stream_channel.delete();
      stream_beat.delete();
    end
  endtask

  // projector

  task automatic drive_projector();
    wproj.unlock = 0;
    wproj.bshift_wr = 0;
    wproj.commit_req = 0;
    case (proj_state)
      ProjIdle: begin
        if (proj_wait > 0) begin
          proj_wait--;
        end else begin
          proj_slot = $urandom_range(NumSlots - 1);
          if (mapped_m[proj_slot] && $urandom_range(99) < 85) begin
            proj_channel = chan_m[proj_slot];
          end else begin
            proj_channel = pick_channel();
          end
          if (window_open && $urandom_range(99) < 50) proj_channel = window_channel;
          proj_state = ProjLock;
          proj_req_cycle = cycle;
          wproj.lock_req = 1;
          wproj.lock_channel = proj_channel;
        end
      end
      ProjLock: begin
        if (cycle - proj_req_cycle > Watchdog) $fatal(1, "lock never granted");
      end
      ProjRead: begin
        if (!wproj.q_req) begin
          if (proj_reads == 0) begin
            proj_quiescent = $urandom_range(99) < 15;
            proj_beat = 0;
            if ($urandom_range(1)) begin
              wproj.unlock = 1;
              proj_locked  = 0;
            end
            proj_state = proj_quiescent ? ProjCommit : ProjWrite;
          end else if (proj_burst || $urandom_range(2) == 0) begin
            // a burst on one beat keeps that ram busy and holds back groups
            wproj.q_req = 1;
            if (!proj_burst) wproj.q_beat = beat_t'($urandom_range(BeatsPerChannel - 1));
            proj_req_cycle = cycle;
            proj_reads--;
          end
        end else if (cycle - proj_req_cycle > Watchdog) begin
          $fatal(1, "quiescent read never granted");
        end
      end
      ProjWrite: begin
        if (!wproj.p_req) begin
          if (proj_beat == BeatsPerChannel) begin
            proj_state = ProjShift;
          end else if ($urandom_range(1)) begin
            wproj.p_req  = 1;
            wproj.p_slot = slot_t'(proj_slot);
            wproj.p_beat = beat_t'(proj_beat);
            for (int w = 0; w < WeightsPerRow; w++) wproj.p_wdata[w] = weight_t'($urandom());
            proj_req_cycle = cycle;
            proj_beat++;
          end
        end else if (cycle - proj_req_cycle > Watchdog) begin
          $fatal(1, "projected write never granted");
        end
      end
      ProjShift: begin
        wproj.bshift_wr = 1;
        wproj.bshift_slot = slot_t'(proj_slot);
        wproj.bshift_data = $urandom();
        proj_state = ProjCommit;
      end
      ProjCommit: begin
        if ($urandom_range(3) == 0) begin
          wproj.commit_req = 1;
          wproj.commit_slot = slot_t'(proj_slot);
          wproj.commit_gen = $urandom_range(99) < 20 ? gen_m[proj_slot] - 1'b1 : gen_m[proj_slot];
          // a solve whose slot was remapped, here with its generation back where it was
          revert.solve_remapped = $urandom_range(99) < 10;
          if (revert.solve_remapped) wproj.commit_gen = gen_m[proj_slot];
          wproj.commit_quiescent = proj_quiescent;
          proj_state = ProjWait;
          proj_req_cycle = cycle;
        end
      end
      default: begin
        if (proj_locked && $urandom_range(7) == 0) begin
          wproj.unlock = 1;
          proj_locked  = 0;
        end
        if (!commit_valid && commit_done_due < 0 && !proj_locked) begin
          proj_state = ProjIdle;
          proj_wait  = $urandom_range(200);
        end
        if (cycle - proj_req_cycle > 4 * Watchdog) $fatal(1, "commit never decided");
      end
    endcase
  endtask

  // dma

  task automatic drive_dma();
    int index;
    wload.st_wr = 0;
    wload.group_req = 0;
    case (dma_state)
      DmaIdle: begin
        if (dma_wait > 0) begin
          dma_wait--;
        end else begin
          for (int i = 0; i < StageBeats; i++) stage_done[i] = 0;
          stage_left = StageBeats;
          dma_state  = DmaStage;
        end
      end
      DmaStage: begin
        if (stage_left == 0) begin
          dma_state = DmaGroup;
        end else if ($urandom_range(3) != 0) begin
          // random order, with an occasional rewrite of a staged beat
          index = $urandom_range(StageBeats - 1);
          if (stage_done[index] && $urandom_range(9) != 0) begin
            for (int i = 0; i < StageBeats; i++) begin
              if (!stage_done[i]) begin
                index = i;
                break;
              end
            end
          end
          if (!stage_done[index]) stage_left--;
          stage_done[index] = 1;
          wload.st_wr = 1;
          wload.st_index = 8'(index);
          wload.st_data = {$urandom(), $urandom()};
          if (index == StageBeats - 1) begin
            stage_shift_word = wload.st_data[31:0];
          end else begin
            stage_word[2*index]   = wload.st_data[31:0];
            stage_word[2*index+1] = wload.st_data[63:32];
          end
        end
      end
      DmaGroup: begin
        wload.group_req = 1;
        if (proj_locked && $urandom_range(1)) begin
          wload.group_channel = proj_channel;
        end else if ($urandom_range(99) < 50 && stream_channel.size() != 0) begin
          wload.group_channel = stream_channel[0];
        end else begin
          wload.group_channel = pick_channel();
        end
        dma_state = DmaWait;
      end
      default: begin
        if (cycle - group_req_cycle > 4 * Watchdog) $fatal(1, "weight-load group never completed");
      end
    endcase
  endtask

  // host reads

  task automatic drive_host();
    logic [31:0] addr;
    hostrd.req = 0;
    if (host_busy || $urandom_range(9) != 0) return;
    case ($urandom_range(
        9
    ))
      0, 1, 2, 3: addr = {16'h0, hot[$urandom_range(HotChannels-1)], 8'($urandom())};
      4: addr = 32'($urandom_range(32'hffff));
      5, 6: addr = ProjectedBase + 32'($urandom_range(32'h3fff));
      7: addr = ShiftBase + 32'($urandom_range(32'hff));
      8: addr = BankShiftBase + 32'($urandom_range(32'h3f));
      default: addr = WindowEnd + 32'($urandom_range(32'h1ffff - 32'h14140));
    endcase
    hostrd.req  = 1;
    hostrd.addr = addr[WstoreHostAddrWidth-1:0];
  endtask

  task automatic drive_all();
    drive_read();
    drive_projector();
    drive_dma();
    drive_host();
    revert.revert = '0;
    if ($urandom_range(999) == 0) revert.revert[$urandom_range(NumSlots-1)] = 1;
    if (commit_valid && $urandom_range(1499) == 0) revert.revert[commit_slot] = 1;
    // stale revert of the committing slot in the request's own cycle
    if (wproj.commit_req && $urandom_range(3) == 0) revert.revert[wproj.commit_slot] = 1;
    if (commit_valid && $urandom_range(999) == 0) revert.solve_remapped = 1;
  endtask

  // main loop

  initial begin
    bit known;
    logic [31:0] word;
    bit ok;

    for (int c = 0; c < NumChannels; c++) begin
      qknown[c]  = 0;
      slot_of[c] = -1;
    end
    for (int b = 0; b < 2; b++) begin
      for (int s = 0; s < NumSlots; s++) begin
        bknown[b][s] = 0;
        for (int r = 0; r < BeatsPerChannel; r++) pknown[b][s][r] = 0;
      end
    end
    for (int h = 0; h < HotChannels; h++) hot[h] = channel_t'($urandom());
    for (int s = 0; s < NumSlots; s++) begin
      gen_m[s] = gen_t'($urandom());
      mapped_m[s] = 0;
      chan_m[s] = channel_t'($urandom());
      if ($urandom_range(99) < 60) begin
        if (!channel_mapped(hot[s%HotChannels])) begin
          mapped_m[s] = 1;
          chan_m[s] = hot[s%HotChannels];
          slot_of[chan_m[s]] = s;
        end
      end
      slotmap.mapped[s] = mapped_m[s];
      slotmap.channel[s] = chan_m[s];
      slotmap.gen[s] = gen_m[s];
    end
    window_open = 0;
    visit_id = 0;
    remap_now = '0;
    model_reset();
    drive_idle();

    rst_n = 0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1;
    reset_left = 0;

    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);

      // reset in mid-traffic
      if (!rst_n) begin
        if (wread.rvalid || wproj.lock_gnt || wproj.q_gnt || wproj.q_rvalid || wproj.p_gnt ||
            wproj.commit_done || hostrd.rvalid || csr.group_done || csr.commit_applied ||
            csr.commit_discarded || !wload.busy) begin
          $fatal(1, "cycle %0d: port active in reset", cycle);
        end
        #1;
        reset_left--;
        if (reset_left == 0) begin
          rst_n = 1;
          drive_all();
        end
        continue;
      end

      check_read();

      // white-box coverage of staging forwarding, counted only
      if (u_dut.u_read.s2.valid && !u_dut.u_read.s2.projected && u_dut.u_read.s2.row_staged)
        n_staged_rows++;
      if (u_dut.u_read.s2.valid && u_dut.u_read.s2.read_shift && u_dut.u_read.s2.shift_staged)
        n_staged_shift++;

      for (int s = 0; s < NumSlots; s++) begin
        if (revert.use_projected[s] !== use_m[s]) begin
          $fatal(1, "cycle %0d: slot %0d use_projected %0d, expected %0d", cycle, s,
                 revert.use_projected[s], use_m[s]);
        end
        if (revert.active_bank[s] !== bank_m[s]) begin
          $fatal(1, "cycle %0d: slot %0d active_bank %0d, expected %0d", cycle, s,
                 revert.active_bank[s], bank_m[s]);
        end
      end
      // commit outcome
      if (commit_done_due == cycle) begin
        if (wproj.commit_done !== 1'b1 || wproj.commit_applied !== commit_done_applied ||
            csr.commit_applied !== commit_done_applied ||
            csr.commit_discarded !== !commit_done_applied) begin
          $fatal(1, "cycle %0d: commit outcome wrong, expected applied %0d", cycle,
                 commit_done_applied);
        end
        // commit and revert from one cycle: the bank toggles and use-projected ends clear
        if (commit_revert_same_cycle && commit_done_applied && !commit_quiescent) begin
          if (revert.active_bank[commit_slot] !== commit_bank_after ||
              revert.use_projected[commit_slot] !== 1'b0) begin
            $fatal(1, "cycle %0d: slot %0d after commit and revert: bank %0d, use_projected %0d",
                   cycle, commit_slot, revert.active_bank[commit_slot],
                   revert.use_projected[commit_slot]);
          end
          n_revert_commit_cycle++;
        end
        commit_revert_same_cycle = 0;
        commit_done_due = -1;
      end else if (wproj.commit_done || csr.commit_applied || csr.commit_discarded) begin
        $fatal(1, "cycle %0d: unexpected commit outcome", cycle);
      end

      // group completion
      if (csr.group_done) begin
        if (!window_open || dma_state != DmaWait) $fatal(1, "cycle %0d: stray group_done", cycle);
        if (proj_locked && proj_channel == window_channel && proj_state != ProjLock) begin
          $fatal(1, "cycle %0d: group landed on locked channel %0d", cycle, window_channel);
        end
        for (int b = 0; b < NumBeams; b++) begin
          for (int i = 0; i < NumInputs; i++) qweight[window_channel][b][i] = window_weight[b][i];
        end
        qshift[window_channel] = window_shift;
        qknown[window_channel] = 1;
        loaded_m[window_channel] = 1;
        window_open = 0;
        n_groups++;
        dma_state = DmaIdle;
        dma_wait  = $urandom_range(300);
      end
      if (csr.group_done) group_outstanding = 0;
      if (wload.busy !== group_outstanding) begin
        $fatal(1, "cycle %0d: busy %0d, expected %0d", cycle, wload.busy, group_outstanding);
      end

      // projector writes
      if (wproj.p_gnt) begin
        if (!wproj.p_req) $fatal(1, "cycle %0d: p_gnt without p_req", cycle);
        prow[!bank_m[wproj.p_slot]][wproj.p_slot][wproj.p_beat]   = wproj.p_wdata;
        pknown[!bank_m[wproj.p_slot]][wproj.p_slot][wproj.p_beat] = 1;
      end
      if (wproj.bshift_wr) begin
        bshift_m[!bank_m[wproj.bshift_slot]][wproj.bshift_slot] = wproj.bshift_data;
        bknown[!bank_m[wproj.bshift_slot]][wproj.bshift_slot]   = 1;
      end

      // projector reads
      if (q_gnt_last) begin
        if (wproj.q_rvalid !== 1'b1) $fatal(1, "cycle %0d: q_rvalid missing", cycle);
        if (qknown[proj_channel] && wproj.q_rdata !== quiescent_row(
                proj_channel, q_beat_last
            )) begin
          $fatal(1, "cycle %0d: quiescent read of channel %0d beat %0d wrong", cycle, proj_channel,
                 q_beat_last);
        end
        n_q_reads++;
      end else if (wproj.q_rvalid) begin
        $fatal(1, "cycle %0d: stray q_rvalid", cycle);
      end
      q_gnt_last  = wproj.q_gnt;
      q_beat_last = wproj.q_beat;
      if (wproj.q_gnt && !wproj.q_req) $fatal(1, "cycle %0d: q_gnt without q_req", cycle);

      // lock grant
      if (wproj.lock_gnt) begin
        if (proj_state != ProjLock) $fatal(1, "cycle %0d: stray lock_gnt", cycle);
        if (wproj.lock_loaded !== loaded_m[proj_channel] ||
            (loaded_m[proj_channel] && wproj.lock_shift !== qshift[proj_channel])) begin
          $fatal(1, "cycle %0d: lock shift or loaded wrong for channel %0d", cycle, proj_channel);
        end
        if (window_open && window_channel == proj_channel) n_groups_locked_wait++;
        proj_locked  = 1;
        proj_state   = ProjRead;
        proj_burst   = $urandom_range(99) < 30;
        proj_reads   = proj_burst ? $urandom_range(40, 10) : $urandom_range(8, 1);
        wproj.q_beat = beat_t'($urandom_range(BeatsPerChannel - 1));
        n_lock++;
      end

      // host read
      if (hostrd.rvalid) begin
        if (!host_busy) $fatal(1, "cycle %0d: stray host rvalid", cycle);
        word = host_expect(host_addr, known);
        ok   = !known || !host_old_known || hostrd.rdata === word || hostrd.rdata === host_old;
        if (host_region(host_addr) == 0 && window_open && window_channel == host_addr[15:8]) begin
          ok = ok || hostrd.rdata === host_word(window_weight[host_addr[7:5]][host_addr[4:0]]);
        end
        if (host_region(host_addr) == 2 && window_open && window_channel == host_addr[7:0]) begin
          ok = ok || hostrd.rdata === window_shift;
        end
        if (!ok) begin
          $fatal(1, "cycle %0d: host read of %h returned %h, expected %h", cycle, host_addr,
                 hostrd.rdata, word);
        end
        n_host[host_region(host_addr)]++;
        host_busy = 0;
      end else if (host_busy && cycle - host_req_cycle > Watchdog) begin
        $fatal(1, "host read never answered");
      end
      if (hostrd.req) begin
        host_busy = 1;
        host_addr = 32'(hostrd.addr);
        host_req_cycle = cycle;
        host_old = host_expect(host_addr, host_old_known);
      end

      // weight read of this cycle
      if (wread.req) take_request();

      // requests that wait for a later boundary
      if (wproj.commit_req) begin
        commit_valid = 1;
        commit_slot = wproj.commit_slot;
        commit_gen = wproj.commit_gen;
        commit_quiescent = wproj.commit_quiescent;
        commit_revert_same_cycle = revert.revert[wproj.commit_slot];
        commit_bank_after = !revert.active_bank[wproj.commit_slot];
      end
      for (int s = 0; s < NumSlots; s++) begin
        if (revert.revert[s]) revert_pend[s] = 1;
      end
      if (wload.group_req) begin
        group_outstanding = 1;
        window_open = 1;
        window_channel = wload.group_channel;
        window_new_seen = 0;
        group_req_cycle = cycle;
        for (int b = 0; b < NumBeams; b++) begin
          for (int i = 0; i < NumInputs; i++) begin
            window_weight[b][i] = weight_of_word(stage_word[b*NumInputs+i]);
          end
        end
        window_shift = stage_shift_word;
      end

      // next cycle's stimulus
      lock_gnt_seen = wproj.lock_gnt;
      q_gnt_seen = wproj.q_gnt;
      p_gnt_seen = wproj.p_gnt;
      #1;
      if (lock_gnt_seen) wproj.lock_req = 0;
      if (q_gnt_seen) wproj.q_req = 0;
      if (p_gnt_seen) wproj.p_req = 0;

      if (cycle % 97000 == 50000) begin
        // reset in mid-traffic, traffic resumes in the first cycle after it
        drive_idle();
        rst_n = 0;
        reset_left = $urandom_range(5, 2);
        model_reset();
        n_resets++;
        continue;
      end

      drive_all();
    end

    $display("reads %0d (projected %0d), window old %0d new %0d", n_reads, n_projected_reads,
             n_old_in_window, n_new_in_window);
    $display("groups %0d (%0d waited on a lock), locks %0d, quiescent reads %0d", n_groups,
             n_groups_locked_wait, n_lock, n_q_reads);
    $display("commits applied %0d (quiescent %0d), discarded %0d, with remap %0d, reverts %0d",
             n_commit_applied, n_commit_quiescent, n_commit_discarded, n_remap_commit,
             n_reverts_applied);
    $display("reverts at a commit's boundary %0d, in the request's cycle and applied %0d",
             n_revert_commit, n_revert_commit_cycle);
    $display("commits void after a remap with the generation unchanged %0d", n_commit_void);
    $display("reads from staging: rows %0d, shift %0d", n_staged_rows, n_staged_shift);
    $display("host reads %0d %0d %0d %0d %0d, resets %0d", n_host[0], n_host[1], n_host[2],
             n_host[3], n_host[4], n_resets);
    if (n_projected_reads == 0 || n_new_in_window == 0 || n_old_in_window == 0 || n_groups == 0 ||
        n_groups_locked_wait == 0 || n_commit_applied == 0 || n_commit_discarded == 0 ||
        n_commit_quiescent == 0 || n_remap_commit == 0 || n_commit_void == 0 ||
        n_reverts_applied == 0 || n_revert_commit == 0 ||
        n_revert_commit_cycle == 0 ||
        n_host[0] == 0 || n_host[1] == 0 || n_host[2] == 0 || n_host[3] == 0 || n_host[4] == 0 ||
        n_resets == 0 || n_q_reads == 0 || n_staged_rows == 0 || n_staged_shift == 0) begin
      $fatal(1, "a scenario was never reached");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
