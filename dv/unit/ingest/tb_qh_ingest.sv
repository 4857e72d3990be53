module tb_qh_ingest;
  import qh_pkg::*;

  localparam int unsigned Seed = 32'h1ce5_0a17;
  localparam int unsigned WatchdogCycles = 600_000;
  localparam int unsigned NumRandomSpectra = 70;
  localparam logic [CountWidth-1:0] CountMax = '1;

  // stream beat and table request of one cycle
  typedef struct {
    bit         valid;
    bit         sos;
    channel_t   channel;
    beat_data_t data;
    bit         wr;
    channel_t   wr_channel;
    bit         wr_map;
    slot_t      wr_slot;
    bit         commit;
  } port_t;

  // stimulus of one cycle
  typedef struct {
    bit    reset;
    port_t port;
  } item_t;

  // inputs as sampled at a clock edge
  typedef struct {
    bit                rst_n;
    port_t             port;
    channel_t          rd_channel;
    bit                rd_shadow;
    int                clip_rd_index;
    bit                clip_clear;
    int                clip_clear_index;
    bit                stats_capture;
    int                stats_pair;
    bit [NumSlots-1:0] mark_start;
    bit [NumSlots-1:0] mark_close;
    bit [NumSlots-1:0] mark_start_new;
    bit [NumSlots-1:0] mark_close_new;
    bit                busy;
    bit                rd_en;
    int                rd_slot;
    int                rd_beat;
  } inputs_t;

  typedef struct {
    bit map;
    int slot;
  } entry_t;

  typedef enum int {
    Hunt,
    InSpectrum,
    Complete
  } frame_state_e;

  typedef enum int {
    Free,
    Filling,
    Full
  } cap_state_e;

  // blanked values given: random, every one set or clear, or alternating in capture order
  typedef enum int {
    ValueRandom,
    ValueSet,
    ValueClear,
    ValueAlternate
  } value_mode_e;

  // blank decision waiting for its cycle
  typedef struct {
    int id;
    int half;
    int slot;
    bit blanked;
    int due;
  } decision_t;

  typedef enum int {
    KindClean,
    KindEarly,
    KindMissing,
    KindSkip,
    KindSosNonzero,
    KindExtraBeat,
    KindShortChannel
  } kind_e;

  logic clk;
  logic rst_n;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [AxisInDataWidth-1:0] s_axis_tdata;
  logic [AxisInUserWidth-1:0] s_axis_tuser;

  qh_beat_if beat ();
  qh_slotmap_if slotmap ();
  qh_mark_if mark ();
  qh_snap_if snap ();
  qh_blank_if blank ();
  qh_ingest_csr_if csr ();

  qh_ingest dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .beat         (beat),
      .slotmap      (slotmap),
      .mark         (mark),
      .snap         (snap),
      .blank        (blank),
      .csr          (csr)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // stimulus state
  int unsigned seed;
  item_t stim_q[$];
  bit started;
  bit in_flight;
  bit write_rejected;
  event edge_done;
  inputs_t cur;
  int cycle_count;
  int gap_mode;
  bit random_csr;
  int acm_hold_min;
  int acm_hold_max;

  // model: framing
  frame_state_e m_frame;
  int m_pos;

  // model: slot table, searched rather than indexed by slot
  entry_t m_active[NumChannels];
  entry_t m_shadow[NumChannels];
  bit m_pending;
  int m_gen[NumSlots];
  bit m_slot_mapped[NumSlots];
  int m_slot_channel[NumSlots];

  // model: clip counters, counting the beat presented in the cycle before
  bit [CountWidth-1:0] m_clip[NumInputs];
  bit [CountWidth-1:0] m_clip_snapshot[NumInputs];
  bit m_snapshot_valid;
  bit m_clip_valid;
  int m_clip_beat;
  bit [InputsPerBeat-1:0] m_clip_bits;

  // model: capture
  cap_state_e m_cap;
  int m_cap_half;
  int m_acm_half;
  beat_data_t m_mem[2][NumSlots][BeatsPerChannel];
  snap_tag_t m_tags[2][NumSlots];
  int m_init_marks;
  int m_init_half;
  bit [NumSlots-1:0] m_mask_start;
  bit [NumSlots-1:0] m_mask_close;
  bit rd_pipe_valid[2];
  beat_data_t rd_pipe_data[2];
  int m_snap_id[2][NumSlots];
  int m_next_id;
  int m_full_overruns;

  // expected outputs after the current edge
  bit e_valid;
  beat_data_t e_data;
  int e_channel;
  int e_beat;
  bit e_sos;
  bit e_hit;
  int e_slot;
  bit [InputsPerBeat-1:0] e_clip;
  bit e_abort;
  bit e_boundary;
  bit e_err;
  frame_err_e e_kind;
  bit [NumSlots-1:0] e_remap;
  bit e_reject;
  bit e_rd_map;
  int e_rd_slot;
  bit [CountWidth-1:0] e_clip_count;
  bit e_handover;
  int e_half;
  snap_tag_t e_tags[NumSlots];
  bit e_overrun;
  bit e_capture;
  int e_capture_half;
  int e_capture_id;

  // half held by the acm: captured snapshot of each slot, from the latest hand-over
  bit acm_seen;
  int acm_ids[NumSlots];
  int acm_handover_cycle;

  // behavioural blank decisions, in capture order, one a cycle at most
  decision_t decision_q[$];
  int decision_last_due;
  int decision_min_delay;
  int decision_max_delay;
  int decision_skip_permille;
  value_mode_e decision_mode;
  bit decision_value[int];
  int decision_cycle[int];
  int capture_cycle[int];

  // emulated acm
  bit acm_holding;
  int acm_raise;
  int acm_hold;
  int acm_reads[$];
  bit acm_busy;

  // emulated sched marks
  bit [NumSlots-1:0] sched_start;
  bit [NumSlots-1:0] sched_close;
  bit [NumSlots-1:0] sched_clear_start;
  bit [NumSlots-1:0] sched_clear_close;
  int sched_delay;
  bit sched_renew;
  bit [NumSlots-1:0] sched_renew_start;
  bit [NumSlots-1:0] sched_renew_close;

  // scenario coverage
  int n_boundaries;
  int n_handovers;
  int n_overruns;
  int n_err[4];
  int n_aborts;
  int n_rejects;
  int n_remaps;
  int n_clear_hits;
  int n_renewed;
  int n_captures;
  int n_reads;
  int n_early_channel_edge;
  int n_valid_tags;
  int n_channel_err_idle;
  int n_clipped_beats;
  int n_decisions;
  int n_blanked;
  int n_late_decisions;
  int n_late_blanked;
  int n_late_max;
  int n_stale_dropped;
  int n_stale_over_new;
  int n_reset_dropped;
  int n_overrun_handovers;
  int n_overrun_blanked;

  // random helpers, kept in a class so that the simulator calls rather than inlines them
  class random_source;
    static int clip_permille = 4;

    static function int urange(int lo, int hi);
      return lo + int'($urandom % (hi - lo + 1));
    endfunction

    static function beat_data_t data();
      logic [AxisInDataWidth-1:0] d;
      int r;
      for (int k = 0; k < 2 * InputsPerBeat; k++) begin
        r = urange(0, 999);
        d[k*SampleWidth+:SampleWidth] = r < clip_permille / 2 ? 8'h7f : r < clip_permille ? 8'h80 :
            8'(urange(-127, 126));
      end
      return d;
    endfunction
  endclass

  function automatic int urange(int lo, int hi);
    return random_source::urange(lo, hi);
  endfunction

  function automatic beat_data_t random_data();
    return random_source::data();
  endfunction

  function automatic bit part_clipped(logic [SampleWidth-1:0] v);
    return (v == 8'h7f) || (v == 8'h80);
  endfunction

  function automatic item_t idle_item();
    item_t it;
    it = '{default: 0};
    it.port.data = random_data();
    it.port.channel = channel_t'($urandom);
    it.port.sos = 1'($urandom);
    return it;
  endfunction

  // stimulus building
  function automatic void push_idle(int count);
    for (int k = 0; k < count; k++) stim_q.push_back(idle_item());
  endfunction

  function automatic void push_gap();
    case (gap_mode)
      0: ;
      1: if (urange(0, 2) == 0) push_idle(urange(1, 3));
      default: if (urange(0, 2) == 0) push_idle(1);
    endcase
  endfunction

  function automatic void push_beat(bit sos, int channel, bit with_gap);
    item_t it;
    if (with_gap) push_gap();
    it = '{default: 0};
    it.port.valid = 1'b1;
    it.port.sos = sos;
    it.port.channel = channel_t'(channel);
    it.port.data = random_data();
    stim_q.push_back(it);
  endfunction

  // one spectrum, possibly malformed at position at
  function automatic void push_spectrum(kind_e kind, int at);
    int channel;
    int stop;
    stop = BeatsPerSpectrum;
    if (kind == KindEarly) stop = at;
    if (kind inside {KindSkip, KindSosNonzero, KindExtraBeat, KindShortChannel}) begin
      stop = at + urange(1, 40);
    end
    for (int pos = 0; pos < stop && pos < BeatsPerSpectrum; pos++) begin
      channel = pos / BeatsPerChannel;
      case (kind)
        KindMissing: push_beat(1'b0, channel, pos != 0);
        KindSkip: push_beat(pos == 0, pos >= at ? (channel + 1) % NumChannels : channel, pos != 0);
        KindSosNonzero:
        push_beat(pos == 0 || pos == at, pos == 0 && at == 0 ? urange(1, 255) : channel, pos != 0);
        KindExtraBeat: begin
          if (pos == at) push_beat(1'b0, channel - 1, 1'b1);
          push_beat(pos == 0, channel, pos != 0);
        end
        KindShortChannel: push_beat(pos == 0, pos >= at ? channel + 1 : channel, pos != 0);
        default: push_beat(pos == 0, channel, pos != 0);
      endcase
    end
  endfunction

  function automatic void push_garbage(int count);
    item_t it;
    for (int k = 0; k < count; k++) begin
      it = idle_item();
      it.port.valid = 1'($urandom);
      if (it.port.sos && it.port.channel == 0) it.port.channel = 1;
      stim_q.push_back(it);
    end
  endfunction

  // inputs for the next edge
  function automatic void drive_next();
    item_t it;
    in_flight = stim_q.size() != 0;
    it = in_flight ? stim_q.pop_front() : idle_item();

    rst_n = !it.reset;
    s_axis_tvalid = it.port.valid;
    s_axis_tdata = it.port.data;
    s_axis_tuser = {it.port.sos, it.port.channel};

    csr.tbl_wr = it.port.wr;
    csr.tbl_wr_channel = it.port.wr_channel;
    csr.tbl_wr_map = it.port.wr_map;
    csr.tbl_wr_slot = it.port.wr_slot;
    csr.tbl_commit = it.port.commit;
    if (random_csr && !it.port.wr && !it.port.commit) begin
      csr.tbl_wr = urange(0, 299) == 0;
      csr.tbl_wr_channel = channel_t'(urange(0, 63));
      csr.tbl_wr_map = urange(0, 5) != 0;
      csr.tbl_wr_slot = slot_t'($urandom);
      csr.tbl_commit = urange(0, 1499) == 0;
    end
    csr.tbl_rd_channel = channel_t'($urandom);
    csr.tbl_rd_shadow = 1'($urandom);
    csr.clip_rd_index = SlotWidth'($urandom);
    csr.clip_clear = 1'b0;
    csr.clip_clear_index = SlotWidth'($urandom);
    csr.stats_capture = urange(0, 199) == 0;
    csr.stats_clip_pair = 4'($urandom);

    // clear an input whose event reaches its counter in this very cycle
    if (!it.reset && m_clip_valid && m_clip_bits != 0 && urange(0, 2) == 0) begin
      for (int j = 0; j < InputsPerBeat; j++) begin
        if (m_clip_bits[j]) begin
          csr.clip_clear = 1'b1;
          csr.clip_clear_index = SlotWidth'(m_clip_beat * InputsPerBeat + j);
          n_clear_hits++;
          break;
        end
      end
    end else if (urange(0, 499) == 0) begin
      csr.clip_clear = 1'b1;
    end

    cur.rst_n = rst_n;
    cur.port.valid = s_axis_tvalid;
    cur.port.sos = s_axis_tuser[ChannelWidth];
    cur.port.channel = s_axis_tuser[ChannelWidth-1:0];
    cur.port.data = s_axis_tdata;
    cur.port.wr = csr.tbl_wr;
    cur.port.wr_channel = csr.tbl_wr_channel;
    cur.port.wr_map = csr.tbl_wr_map;
    cur.port.wr_slot = csr.tbl_wr_slot;
    cur.port.commit = csr.tbl_commit;
    cur.rd_channel = csr.tbl_rd_channel;
    cur.rd_shadow = csr.tbl_rd_shadow;
    cur.clip_rd_index = int'(csr.clip_rd_index);
    cur.clip_clear = csr.clip_clear;
    cur.clip_clear_index = int'(csr.clip_clear_index);
    cur.stats_capture = csr.stats_capture;
    cur.stats_pair = int'(csr.stats_clip_pair);
    cur.mark_start = mark.start;
    cur.mark_close = mark.close;
    cur.mark_start_new = mark.start_new;
    cur.mark_close_new = mark.close_new;
    cur.busy = snap.busy;
    cur.rd_en = snap.rd_en;
    cur.rd_slot = int'(snap.rd_slot);
    cur.rd_beat = int'(snap.rd_beat);
  endfunction

  // one clock edge at a time: drive, model, check, answer as acm and sched
  initial begin
    wait (started);
    forever begin
      drive_next();
      @(posedge clk);
      @(negedge clk);
      cycle_count++;
      if (cycle_count > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycle_count);
      model_step();
      check();
      acm_step();
      sched_step();
      decision_step();
      if (cur.port.wr) write_rejected = e_reject;
      in_flight = 0;
      ->edge_done;
    end
  end

  task automatic drain();
    while (stim_q.size() != 0 || in_flight) @(edge_done);
  endtask

  // model
  function automatic void model_reset();
    m_frame = Hunt;
    m_pos   = 0;
    for (int c = 0; c < NumChannels; c++) begin
      m_active[c] = '{0, 0};
      m_shadow[c] = '{0, 0};
    end
    m_pending = 0;
    for (int s = 0; s < NumSlots; s++) begin
      m_gen[s] = 0;
      m_slot_mapped[s] = 0;
      m_slot_channel[s] = 0;
    end
    for (int i = 0; i < NumInputs; i++) m_clip[i] = '0;
    m_snapshot_valid = 0;
    m_clip_valid = 0;
    m_clip_bits = '0;
    m_cap = Free;
    m_cap_half = 0;
    m_acm_half = 0;
    m_init_marks = 0;
    for (int h = 0; h < 2; h++) begin
      for (int s = 0; s < NumSlots; s++) m_tags[h][s] = '0;
    end
    for (int k = 0; k < 2; k++) rd_pipe_valid[k] = 0;
    for (int h = 0; h < 2; h++) begin
      for (int s = 0; s < NumSlots; s++) m_snap_id[h][s] = -1;
    end
    m_full_overruns = 0;
    acm_seen = 0;
    e_valid = 0;
    e_clip = '0;
    e_capture = 0;
  endfunction

  function automatic void rebuild_slot_view();
    for (int s = 0; s < NumSlots; s++) begin
      m_slot_mapped[s]  = 0;
      m_slot_channel[s] = 0;
    end
    for (int c = 0; c < NumChannels; c++) begin
      if (m_active[c].map) begin
        if (m_slot_mapped[m_active[c].slot])
          $fatal(1, "model: two channels on slot %0d", m_active[c].slot);
        m_slot_mapped[m_active[c].slot]  = 1;
        m_slot_channel[m_active[c].slot] = c;
      end
    end
  endfunction

  function automatic void model_step();
    bit boundary;
    bit good;
    bit early;
    bit missing;
    bit chan_err;
    bit last;
    bit applied;
    bit captured;
    bit begun;
    bit [InputsPerBeat-1:0] clip;
    bit old_mapped[NumSlots];
    int old_channel[NumSlots];
    bit conflict;
    bit prev_valid;
    int prev_beat;
    bit [InputsPerBeat-1:0] prev_clip;
    cap_state_e cap_before;

    prev_valid = e_valid;
    prev_beat = e_beat;
    prev_clip = e_clip;

    e_valid = 0;
    e_abort = 0;
    e_boundary = 0;
    e_err = 0;
    e_kind = FrameErrNone;
    e_remap = '0;
    e_reject = 0;
    e_handover = 0;
    e_overrun = 0;
    e_clip = '0;
    e_capture = 0;

    if (!cur.rst_n) begin
      model_reset();
      return;
    end

    // acm read data in the second cycle after the request cycle
    rd_pipe_valid[1] = rd_pipe_valid[0];
    rd_pipe_data[1]  = rd_pipe_data[0];
    rd_pipe_valid[0] = cur.rd_en;
    if (cur.rd_en) rd_pipe_data[0] = m_mem[m_acm_half][cur.rd_slot][cur.rd_beat];

    // read ports see the state before the edge
    e_rd_map = cur.rd_shadow ? m_shadow[cur.rd_channel].map : m_active[cur.rd_channel].map;
    e_rd_slot = cur.rd_shadow ? m_shadow[cur.rd_channel].slot : m_active[cur.rd_channel].slot;
    e_clip_count = m_clip[cur.clip_rd_index];

    // the record copy holds what a read in the capture cycle would return
    if (cur.stats_capture) begin
      for (int i = 0; i < NumInputs; i++) m_clip_snapshot[i] = m_clip[i];
      m_snapshot_valid = 1;
      n_captures++;
    end

    // marks of a capture are sampled two edges after its boundary
    if (m_init_marks != 0) m_init_marks--;
    // a carried mark set again at the boundary is kept
    if (m_init_marks == 1) begin
      if (((m_mask_start & cur.mark_start_new) | (m_mask_close & cur.mark_close_new)) != 0) begin
        n_renewed++;
      end
      for (int s = 0; s < NumSlots; s++) begin
        m_tags[m_init_half][s].start = cur.mark_start[s] && !(m_mask_start[s] && !cur.mark_start_new[s]);
        m_tags[m_init_half][s].close = cur.mark_close[s] && !(m_mask_close[s] && !cur.mark_close_new[s]);
        m_tags[m_init_half][s].gen = gen_t'(m_gen[s]);
      end
    end

    // clip events of the beat presented two edges back
    for (int i = 0; i < NumInputs; i++) begin
      bit event_in;
      event_in = m_clip_valid && (m_clip_beat == i / InputsPerBeat) && m_clip_bits[i%InputsPerBeat];
      if (cur.clip_clear && cur.clip_clear_index == i) m_clip[i] = event_in ? 1 : 0;
      else if (event_in && m_clip[i] != CountMax) m_clip[i] = m_clip[i] + 1;
    end
    m_clip_valid = prev_valid;
    m_clip_beat = prev_beat;
    m_clip_bits = prev_clip;

    // framing
    boundary = 0;
    good = 0;
    early = 0;
    missing = 0;
    chan_err = 0;
    if (cur.port.valid) begin
      case (m_frame)
        Hunt: boundary = cur.port.sos && cur.port.channel == 0;
        Complete: begin
          if (!cur.port.sos) missing = 1;
          else if (cur.port.channel != 0) chan_err = 1;
          else boundary = 1;
        end
        default: begin
          if (cur.port.sos && cur.port.channel == 0) begin
            early = 1;
            boundary = 1;
          end else if (cur.port.sos || int'(cur.port.channel) != m_pos / BeatsPerChannel) begin
            chan_err = 1;
          end else begin
            good = 1;
          end
        end
      endcase
    end
    last = good && m_pos == BeatsPerSpectrum - 1;
    e_abort = (m_frame == InSpectrum) && (early || chan_err);
    e_err = early || missing || chan_err;
    e_kind = early ? FrameErrEarlySos : missing ? FrameErrMissingSos :
        chan_err ? FrameErrChannel : FrameErrNone;
    e_boundary = boundary;

    // table commit at the boundary
    applied = boundary && m_pending;
    if (applied) begin
      for (int s = 0; s < NumSlots; s++) begin
        old_mapped[s]  = m_slot_mapped[s];
        old_channel[s] = m_slot_channel[s];
      end
      for (int c = 0; c < NumChannels; c++) m_active[c] = m_shadow[c];
      rebuild_slot_view();
      for (int s = 0; s < NumSlots; s++) begin
        e_remap[s] = (old_mapped[s] != m_slot_mapped[s]) ||
            (old_mapped[s] && old_channel[s] != m_slot_channel[s]);
        if (e_remap[s]) m_gen[s] = (m_gen[s] + 1) % 256;
      end
    end

    // shadow write
    if (cur.port.wr) begin
      conflict = 0;
      if (cur.port.wr_map) begin
        for (int c = 0; c < NumChannels; c++) begin
          if (c != int'(cur.port.wr_channel) && m_shadow[c].map && m_shadow[c].slot == int'(cur.port.wr_slot))
            conflict = 1;
        end
      end
      e_reject = conflict;
      if (!conflict)
        m_shadow[cur.port.wr_channel] = cur.port.wr_map ? '{1, int'(cur.port.wr_slot)} : '{0, 0};
    end
    m_pending = cur.port.commit || (m_pending && !applied);

    // presented beat
    if (boundary || good) begin
      e_valid = 1;
      e_data = cur.port.data;
      e_channel = int'(cur.port.channel);
      e_beat = boundary ? 0 : m_pos % BeatsPerChannel;
      e_sos = boundary;
      e_hit = m_active[cur.port.channel].map;
      e_slot = m_active[cur.port.channel].slot;
      for (int j = 0; j < InputsPerBeat; j++) begin
        clip[j] = part_clipped(cur.port.data[j].re) || part_clipped(cur.port.data[j].im);
      end
      e_clip = clip;
    end

    if (boundary) begin
      m_frame = InSpectrum;
      m_pos   = 1;
    end else if (missing || chan_err) begin
      m_frame = Hunt;
    end else if (good) begin
      m_pos++;
      if (m_pos == BeatsPerSpectrum) m_frame = Complete;
    end

    // capture
    cap_before = m_cap;
    begun = 0;
    if (boundary) begin
      if (m_cap != Full) begin
        begun = 1;
      end else if (cur.busy) begin
        e_overrun = 1;
        m_full_overruns++;
      end else begin
        e_handover = 1;
        e_half = m_cap_half;
        for (int s = 0; s < NumSlots; s++) begin
          e_tags[s] = m_tags[m_cap_half][s];
          m_mask_start[s] = m_tags[m_cap_half][s].start;
          m_mask_close[s] = m_tags[m_cap_half][s].close;
          acm_ids[s] = m_snap_id[m_cap_half][s];
        end
        acm_seen = 1;
        acm_handover_cycle = cycle_count;
        if (m_full_overruns != 0) begin
          n_overrun_handovers++;
          for (int s = 0; s < NumSlots; s++) begin
            if (acm_ids[s] >= 0 && decision_value.exists(acm_ids[s]) && decision_value[acm_ids[s]])
              n_overrun_blanked++;
          end
        end
        m_full_overruns = 0;
        m_acm_half = m_cap_half;
        m_cap_half = 1 - m_cap_half;
        begun = 1;
      end
      if (begun) begin
        if (!e_handover) begin
          m_mask_start = '0;
          m_mask_close = '0;
        end
        m_cap = Filling;
        for (int s = 0; s < NumSlots; s++) begin
          m_tags[m_cap_half][s].valid = 0;
          m_tags[m_cap_half][s].clipped = 0;
          m_snap_id[m_cap_half][s] = -1;
        end
        m_init_marks = 3;
        m_init_half  = m_cap_half;
      end
    end else if ((missing || chan_err) && m_cap == Filling) begin
      m_cap = Free;
    end else if (last && m_cap == Filling) begin
      m_cap = Full;
    end
    captured = e_valid && (boundary ? begun : cap_before == Filling);
    if (captured && e_hit) begin
      m_mem[m_cap_half][e_slot][e_beat] = cur.port.data;
      if (e_clip != 0) m_tags[m_cap_half][e_slot].clipped = 1;
      if (e_beat == BeatsPerChannel - 1) begin
        m_tags[m_cap_half][e_slot].valid = 1;
        e_capture = 1;
        e_capture_half = m_cap_half;
        e_capture_id = m_next_id++;
        capture_cycle[e_capture_id] = cycle_count;
        m_snap_id[m_cap_half][e_slot] = e_capture_id;
      end
    end

  endfunction

  // compare the design against the model
  function automatic void check();
    if (!cur.rst_n) begin
      if (beat.valid || beat.abort || mark.boundary || mark.handover || snap.handover ||
          csr.boundary || csr.frame_err || csr.acm_overrun || csr.tbl_reject ||
          slotmap.remap != 0 || s_axis_tready || blank.capture) begin
        $fatal(1, "output active in reset");
      end
      return;
    end
    if (!s_axis_tready) $fatal(1, "tready low out of reset");
    if (beat.valid !== e_valid)
      $fatal(1, "cycle %0d: beat valid %b, expected %b", cycle_count, beat.valid, e_valid);
    if (e_valid) begin
      if (beat.data !== e_data) $fatal(1, "cycle %0d: beat data", cycle_count);
      if (beat.channel !== channel_t'(e_channel) || beat.beat !== beat_t'(e_beat) || beat.sos !== e_sos) begin
        $fatal(1, "cycle %0d: beat position %0d.%0d sos %b, expected %0d.%0d sos %b", cycle_count,
               beat.channel, beat.beat, beat.sos, e_channel, e_beat, e_sos);
      end
      if (beat.slot_hit !== e_hit || (e_hit && beat.slot !== slot_t'(e_slot))) begin
        $fatal(1, "cycle %0d: slot lookup %b/%0d, expected %b/%0d", cycle_count, beat.slot_hit,
               beat.slot, e_hit, e_slot);
      end
    end
    if (beat.abort !== e_abort)
      $fatal(1, "cycle %0d: abort %b, expected %b", cycle_count, beat.abort, e_abort);
    if (mark.boundary !== e_boundary || csr.boundary !== e_boundary)
      $fatal(1, "cycle %0d: boundary", cycle_count);
    if (csr.frame_err !== e_err || (e_err && csr.frame_err_kind !== e_kind)) begin
      $fatal(1, "cycle %0d: frame error %b %s, expected %b %s", cycle_count, csr.frame_err,
             csr.frame_err_kind.name(), e_err, e_kind.name());
    end
    if (slotmap.remap !== e_remap)
      $fatal(1, "cycle %0d: remap %h, expected %h", cycle_count, slotmap.remap, e_remap);
    for (int s = 0; s < NumSlots; s++) begin
      if (slotmap.mapped[s] !== m_slot_mapped[s] || slotmap.channel[s] !== channel_t'(m_slot_channel[s]) ||
          slotmap.gen[s] !== gen_t'(m_gen[s])) begin
        $fatal(1, "cycle %0d: slot %0d map %b/%0d/%0d, expected %b/%0d/%0d", cycle_count, s,
               slotmap.mapped[s], slotmap.channel[s], slotmap.gen[s], m_slot_mapped[s],
               m_slot_channel[s], m_gen[s]);
      end
    end
    if (csr.tbl_pending !== m_pending) $fatal(1, "cycle %0d: pending", cycle_count);
    if (csr.tbl_reject !== e_reject)
      $fatal(1, "cycle %0d: reject %b, expected %b", cycle_count, csr.tbl_reject, e_reject);
    if (csr.tbl_rd_map !== e_rd_map || (e_rd_map && csr.tbl_rd_slot !== slot_t'(e_rd_slot))) begin
      $fatal(1, "cycle %0d: table read", cycle_count);
    end
    if (csr.clip_rd_count !== e_clip_count) begin
      $fatal(1, "cycle %0d: clip count %0d, expected %0d", cycle_count, csr.clip_rd_count,
             e_clip_count);
    end
    if (m_snapshot_valid && csr.stats_clip_data !== {m_clip_snapshot[2*cur.stats_pair+1],
                                                     m_clip_snapshot[2*cur.stats_pair]}) begin
      $fatal(1, "cycle %0d: captured clip pair %0d %h", cycle_count, cur.stats_pair,
             csr.stats_clip_data);
    end
    if (snap.handover !== e_handover || mark.handover !== e_handover)
      $fatal(1, "cycle %0d: handover %b, expected %b", cycle_count, snap.handover, e_handover);
    if (e_handover) begin
      if (snap.half !== 1'(e_half)) $fatal(1, "cycle %0d: handover half", cycle_count);
      for (int s = 0; s < NumSlots; s++) begin
        if (mark.carried_start[s] !== e_tags[s].start || mark.carried_close[s] !== e_tags[s].close) begin
          $fatal(1, "cycle %0d: carried marks of slot %0d", cycle_count, s);
        end
      end
    end
    // the acm's tags in every cycle, with each decision shown from the cycle after it
    if (acm_seen) begin
      for (int s = 0; s < NumSlots; s++) begin
        snap_tag_t expected;
        expected = e_tags[s];
        expected.blanked = acm_blanked(s);
        if (snap.tags[s] !== expected) begin
          $fatal(1, "cycle %0d: tag of slot %0d %h, expected %h", cycle_count, s, snap.tags[s],
                 expected);
        end
      end
    end
    if (blank.capture !== e_capture)
      $fatal(1, "cycle %0d: capture %b, expected %b", cycle_count, blank.capture, e_capture);
    if (e_capture && blank.capture_half !== 1'(e_capture_half))
      $fatal(
          1,
          "cycle %0d: capture half %b, expected %0d",
          cycle_count,
          blank.capture_half,
          e_capture_half
      );
    if (csr.acm_overrun !== e_overrun)
      $fatal(1, "cycle %0d: overrun %b, expected %b", cycle_count, csr.acm_overrun, e_overrun);
    if (rd_pipe_valid[1] && snap.rd_data !== rd_pipe_data[1]) begin
      $fatal(1, "cycle %0d: snapshot read %h, expected %h", cycle_count, snap.rd_data,
             rd_pipe_data[1]);
    end

    // coverage
    if (e_boundary) n_boundaries++;
    if (e_handover) n_handovers++;
    if (e_overrun) n_overruns++;
    if (e_err) n_err[e_kind]++;
    if (e_abort) n_aborts++;
    if (e_err && !e_abort && e_kind == FrameErrChannel) n_channel_err_idle++;
    if (e_valid && e_clip != 0) n_clipped_beats++;
    if (e_reject) n_rejects++;
    if (e_remap != 0) n_remaps++;
    if (rd_pipe_valid[1]) n_reads++;
  endfunction

  // blanked bit of the acm's half: the decision of the snapshot captured there, once given
  function automatic bit acm_blanked(int slot);
    int id;
    id = acm_ids[slot];
    if (id < 0 || !decision_cycle.exists(id)) return 0;
    return decision_cycle[id] < cycle_count ? decision_value[id] : 0;
  endfunction

  // blank unit: answers each capture after 1 to 6 cycles, keeping capture order
  function automatic void decision_step();
    decision_t d;
    int lo;
    blank.decision = 1'b0;
    blank.decision_half = 1'($urandom);
    blank.decision_slot = slot_t'($urandom);
    blank.decision_blanked = 1'($urandom);
    if (!cur.rst_n) begin
      n_reset_dropped += decision_q.size();
      decision_q.delete();
      decision_last_due = 0;
      return;
    end
    if (e_capture && urange(0, 999) >= decision_skip_permille) begin
      lo = decision_last_due + 1 - cycle_count;
      if (lo < decision_min_delay) lo = decision_min_delay;
      if (lo > decision_max_delay)
        $fatal(
            1,
            "cycle %0d: no cycle left for a decision, last due %0d, delays %0d to %0d",
            cycle_count,
            decision_last_due,
            decision_min_delay,
            decision_max_delay
        );
      d.id   = e_capture_id;
      d.half = e_capture_half;
      d.slot = e_slot;
      case (decision_mode)
        ValueSet: d.blanked = 1'b1;
        ValueClear: d.blanked = 1'b0;
        ValueAlternate: d.blanked = d.id % 2 == 1;
        default: d.blanked = urange(0, 1);
      endcase
      d.due = cycle_count + urange(lo, decision_max_delay);
      decision_value[d.id] = d.blanked;
      decision_last_due = d.due;
      decision_q.push_back(d);
    end
    if (decision_q.size() != 0 && decision_q[0].due == cycle_count) begin
      d = decision_q.pop_front();
      blank.decision = 1'b1;
      blank.decision_half = 1'(d.half);
      blank.decision_slot = slot_t'(d.slot);
      blank.decision_blanked = d.blanked;
      decision_cycle[d.id] = cycle_count;
      n_decisions++;
      if (d.blanked) n_blanked++;
      if (acm_seen && d.half == m_acm_half && acm_ids[d.slot] == d.id) begin
        if (cycle_count >= acm_handover_cycle) begin
          n_late_decisions++;
          if (d.blanked) n_late_blanked++;
          if (cycle_count - acm_handover_cycle > n_late_max)
            n_late_max = cycle_count - acm_handover_cycle;
        end
      end else if (m_snap_id[d.half][d.slot] != d.id) begin
        // a capture restarted in its half after its beat 3
        if (m_snap_id[d.half][d.slot] >= 0 && capture_cycle[m_snap_id[d.half][d.slot]] < cycle_count)
          n_stale_over_new++;
        else n_stale_dropped++;
      end
    end
    // the acm issues its first row no earlier than 8 cycles after the hand-over
    if (acm_seen && cycle_count == acm_handover_cycle + 7) begin
      foreach (decision_q[k]) begin
        if (decision_q[k].half == m_acm_half && acm_ids[decision_q[k].slot] == decision_q[k].id)
          $fatal(1, "cycle %0d: decision of slot %0d still due", cycle_count, decision_q[k].slot);
      end
    end
  endfunction

  // acm: takes a handed-over half, reads its valid slots, holds it a while
  function automatic void acm_step();
    if (!cur.rst_n) begin
      acm_holding = 0;
      acm_busy = 0;
      acm_reads.delete();
    end else if (snap.handover) begin
      if (acm_holding || acm_busy) $fatal(1, "hand-over while the acm holds a half");
      acm_holding = 1;
      acm_raise = urange(0, 2);
      acm_hold = urange(acm_hold_min, acm_hold_max);
      acm_reads.delete();
      for (int s = 0; s < NumSlots; s++) begin
        if (snap.tags[s].valid) begin
          n_valid_tags++;
          for (int b = 0; b < BeatsPerChannel; b++) acm_reads.push_back(s * BeatsPerChannel + b);
        end
      end
      acm_reads.shuffle();
    end
    snap.rd_en = 1'b0;
    if (acm_holding) begin
      if (acm_raise != 0) begin
        acm_raise--;
      end else begin
        acm_busy = 1;
        if (acm_reads.size() != 0) begin
          if (urange(0, 9) < 7) begin
            int a;
            a = acm_reads.pop_front();
            snap.rd_en = 1'b1;
            snap.rd_slot = slot_t'(a / BeatsPerChannel);
            snap.rd_beat = beat_t'(a % BeatsPerChannel);
          end
        end else if (acm_hold != 0) begin
          acm_hold--;
        end else begin
          acm_holding = 0;
          acm_busy = 0;
        end
      end
    end
    if (!snap.rd_en) begin
      snap.rd_slot = slot_t'($urandom);
      snap.rd_beat = beat_t'($urandom);
    end
    snap.busy = acm_busy;
  endfunction

  // sched: pending marks, cleared one or two cycles after the half that carried them.
  // Some carried marks are set again one cycle after the hand-over, which is where
  // sched sets the marks of the boundary that handed the half over. A set wins over
  // a clear, and start_new and close_new show the bits set for one cycle.
  function automatic void sched_step();
    bit [NumSlots-1:0] new_start;
    bit [NumSlots-1:0] new_close;
    new_start = '0;
    new_close = '0;
    if (!cur.rst_n) begin
      sched_start = '0;
      sched_close = '0;
      sched_clear_start = '0;
      sched_clear_close = '0;
      sched_delay = 0;
      sched_renew = 0;
    end else begin
      if (sched_delay != 0) sched_delay--;
      if (sched_delay == 0) begin
        sched_start &= ~sched_clear_start;
        sched_close &= ~sched_clear_close;
        sched_clear_start = '0;
        sched_clear_close = '0;
      end
      if (mark.handover) begin
        if ((mark.carried_start & ~sched_start) != 0 || (mark.carried_close & ~sched_close) != 0) begin
          $fatal(1, "cycle %0d: a carried mark was not pending", cycle_count);
        end
        sched_clear_start = mark.carried_start;
        sched_clear_close = mark.carried_close;
        sched_delay = urange(1, 2);
        sched_renew = urange(0, 3) == 0;
        sched_renew_start = mark.carried_start & NumSlots'($urandom);
        sched_renew_close = mark.carried_close & NumSlots'($urandom);
      end else if (sched_renew) begin
        new_start   = sched_renew_start;
        new_close   = sched_renew_close;
        sched_renew = 0;
      end else if (urange(0, 59) == 0) begin
        if (urange(0, 1) == 0) new_start[urange(0, NumSlots-1)] = 1'b1;
        else new_close[urange(0, NumSlots-1)] = 1'b1;
      end
      sched_start |= new_start;
      sched_close |= new_close;
      sched_clear_start &= ~new_start;
      sched_clear_close &= ~new_close;
    end
    mark.start = sched_start;
    mark.close = sched_close;
    mark.start_new = new_start;
    mark.close_new = new_close;
  endfunction

  task automatic do_reset(int cycles);
    item_t it;
    for (int k = 0; k < cycles; k++) begin
      it = idle_item();
      it.reset = 1'b1;
      it.port.valid = 1'b1;
      stim_q.push_back(it);
    end
    drain();
  endtask

  // table write through the stimulus queue
  task automatic table_write(int channel, bit map, int slot, int expect_reject);
    item_t it;
    it = idle_item();
    it.port.valid = 1'b0;
    it.port.wr = 1'b1;
    it.port.wr_channel = channel_t'(channel);
    it.port.wr_map = map;
    it.port.wr_slot = slot_t'(slot);
    stim_q.push_back(it);
    drain();
    if (expect_reject >= 0 && int'(write_rejected) != expect_reject) begin
      $fatal(1, "table write %0d->%0d: reject %b", channel, slot, write_rejected);
    end
  endtask

  task automatic table_commit();
    item_t it;
    it = idle_item();
    it.port.valid = 1'b0;
    it.port.commit = 1'b1;
    stim_q.push_back(it);
    drain();
  endtask

  // unmap one mapped channel and give its slot to an unmapped one
  task automatic change_shadow();
    int from;
    int to;
    int slot;
    from = urange(0, NumChannels - 1);
    for (int k = 0; k < NumChannels && !m_shadow[from].map; k++) from = (from + 1) % NumChannels;
    if (!m_shadow[from].map) $fatal(1, "no mapped channel to move");
    slot = m_shadow[from].slot;
    to   = urange(0, NumChannels - 1);
    while (m_shadow[to].map) to = urange(0, NumChannels - 1);
    table_write(from, 1'b0, 0, 0);
    table_write(to, 1'b1, slot, 0);
  endtask

  // map a channel to a slot in the shadow, unmapping the slot's channel first
  task automatic map_channel(int channel, int slot);
    for (int c = 0; c < NumChannels; c++) begin
      if (c != channel && m_shadow[c].map && m_shadow[c].slot == slot) table_write(c, 1'b0, 0, 0);
    end
    table_write(channel, 1'b1, slot, 0);
  endtask

  // new delays apply once every decision on its way has been given
  task automatic decision_delay(int min_delay, int max_delay);
    while (decision_q.size() != 0) @(edge_done);
    decision_min_delay = min_delay;
    decision_max_delay = max_delay;
  endtask

  // commit placed at an offset from the cycle that accepts the next sos
  task automatic commit_at_offset(int offset);
    int sos_index;
    int remaps_before;
    int boundaries_before;
    int target;
    push_spectrum(KindClean, 0);
    drain();
    change_shadow();
    change_shadow();
    push_idle(8);
    sos_index = stim_q.size();
    gap_mode  = 0;
    push_spectrum(KindClean, 0);
    target = sos_index + offset;
    stim_q[target].port.commit = 1'b1;
    remaps_before = n_remaps;
    boundaries_before = n_boundaries;
    drain();
    if (n_boundaries != boundaries_before + 1) $fatal(1, "commit test: boundary count");
    if (offset < 0 && n_remaps != remaps_before + 1)
      $fatal(1, "commit at %0d: not applied at this boundary", offset);
    if (offset >= 0 && n_remaps != remaps_before)
      $fatal(1, "commit at %0d: applied too early", offset);
    if ((offset >= 0) != m_pending) $fatal(1, "commit at %0d: pending flag", offset);
    push_spectrum(KindClean, 0);
    drain();
    if (m_pending) $fatal(1, "commit at %0d: still pending", offset);
    if (offset >= 0 && n_remaps != remaps_before + 1)
      $fatal(1, "commit at %0d: not applied at the next boundary", offset);
  endtask

  // a batch of random spectra
  task automatic random_spectra(int count);
    kind_e kind;
    int r;
    int at;
    for (int n = 0; n < count; n++) begin
      gap_mode = urange(0, 2);
      r = urange(0, 99);
      kind = r < 60 ? KindClean : r < 70 ? KindEarly : r < 76 ? KindMissing : r < 82 ? KindSkip :
          r < 88 ? KindSosNonzero : r < 94 ? KindExtraBeat : KindShortChannel;
      at = urange(1, BeatsPerSpectrum - 1);
      if (kind == KindEarly && urange(0, 1) == 0) begin
        // early sos right after a channel's last beat, at full rate
        at = BeatsPerChannel * urange(1, NumChannels - 1);
        gap_mode = 0;
        n_early_channel_edge++;
      end
      if (kind inside {KindSkip, KindSosNonzero, KindExtraBeat})
        at = BeatsPerChannel * urange(1, NumChannels - 1);
      if (kind == KindShortChannel)
        at = BeatsPerChannel * urange(0, NumChannels - 2) + urange(1, 3);
      if (kind == KindSosNonzero && urange(0, 2) == 0) at = 0;
      if (kind == KindMissing || at == 0) begin
        push_spectrum(KindClean, 0);
      end
      push_spectrum(kind, at);
      if (kind == KindEarly) begin
        push_spectrum(KindClean, 0);
      end
      drain();
    end
  endtask

  initial begin
    seed = Seed;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    rst_n = 1'b0;
    s_axis_tvalid = 1'b1;
    s_axis_tdata = '0;
    s_axis_tuser = '0;
    snap.busy = 1'b0;
    snap.rd_en = 1'b0;
    mark.start = '0;
    mark.close = '0;
    mark.start_new = '0;
    mark.close_new = '0;
    blank.decision = 1'b0;
    blank.decision_half = 1'b0;
    blank.decision_slot = '0;
    blank.decision_blanked = 1'b0;
    decision_delay(1, 6);
    decision_skip_permille = 0;
    decision_mode = ValueRandom;
    decision_last_due = 0;
    gap_mode = 0;
    random_source::clip_permille = 4;
    random_csr = 0;
    acm_hold_min = 20;
    acm_hold_max = 800;
    cycle_count = 0;
    model_reset();
    #1;
    if (beat.valid || beat.abort || snap.handover || mark.boundary || s_axis_tready) begin
      $fatal(1, "outputs active before the first clock edge in reset");
    end

    started = 1'b1;
    do_reset(4);

    // beats before the first sos are dropped silently
    push_garbage(200);
    drain();
    if (n_err[1] + n_err[2] + n_err[3] != 0 || n_boundaries != 0) $fatal(1, "garbage before sync");

    // duplicate rejection and moves
    table_write(10, 1'b1, 3, 0);
    table_write(11, 1'b1, 3, 1);
    table_write(10, 1'b1, 4, 0);
    table_write(11, 1'b1, 3, 0);
    table_write(11, 1'b1, 3, 0);
    table_write(12, 1'b1, 4, 1);
    table_write(10, 1'b0, 0, 0);
    table_write(12, 1'b1, 4, 0);
    table_write(0, 1'b1, 7, 0);
    table_write(255, 1'b1, 31, 0);
    for (int c = 20; c < 48; c++) table_write(c, 1'b1, c - 16, -1);
    table_commit();
    push_idle(20);
    push_spectrum(KindClean, 0);
    push_spectrum(KindClean, 0);
    drain();
    if (n_remaps == 0) $fatal(1, "first commit not applied");

    // commit timing around one boundary
    for (int offset = -3; offset <= 2; offset++) commit_at_offset(offset);

    // every framing error kind at full rate
    gap_mode = 0;
    push_spectrum(KindClean, 0);
    push_spectrum(KindSosNonzero, 0);
    push_spectrum(KindClean, 0);
    push_spectrum(KindMissing, 0);
    push_spectrum(KindClean, 0);
    push_spectrum(KindSkip, BeatsPerChannel * 100);
    push_spectrum(KindClean, 0);
    push_spectrum(KindEarly, BeatsPerChannel * 37);
    n_early_channel_edge++;
    push_spectrum(KindClean, 0);
    push_spectrum(KindShortChannel, BeatsPerChannel * 50 + 2);
    push_spectrum(KindClean, 0);
    push_spectrum(KindExtraBeat, BeatsPerChannel * 60);
    push_spectrum(KindSosNonzero, BeatsPerChannel * 70);
    push_spectrum(KindEarly, 1);
    push_spectrum(KindEarly, BeatsPerSpectrum - 1);
    push_spectrum(KindClean, 0);
    drain();
    if (n_err[FrameErrEarlySos] != 3 || n_err[FrameErrMissingSos] != 1 ||
        n_err[FrameErrChannel] != 5 || n_channel_err_idle != 1) begin
      $fatal(1, "directed framing errors miscounted");
    end

    // clean spectra at full rate, every half handed over
    acm_hold_min = 0;
    acm_hold_max = 50;
    gap_mode = 0;
    for (int n = 0; n < 4; n++) push_spectrum(KindClean, 0);
    drain();

    // acm holding over several spectra
    acm_hold_min = 2500;
    acm_hold_max = 4000;
    for (int n = 0; n < 8; n++) push_spectrum(KindClean, 0);
    push_spectrum(KindEarly, 300);
    push_spectrum(KindClean, 0);
    push_spectrum(KindSkip, 500);
    push_spectrum(KindClean, 0);
    drain();
    if (n_overruns == 0) $fatal(1, "no overrun seen");

    // blank_last_channel_peak: channel 255 decided after the hand-over, at each delay
    map_channel(255, 31);
    map_channel(0, 7);
    table_commit();
    acm_hold_min = 0;
    acm_hold_max = 50;
    gap_mode = 0;
    for (int delay = 1; delay <= 6; delay++) begin
      decision_delay(delay, delay);
      push_spectrum(KindClean, 0);
      push_spectrum(KindClean, 0);
      drain();
    end
    decision_delay(1, 6);
    for (int n = 0; n < 4; n++) push_spectrum(KindClean, 0);
    drain();
    if (n_late_max != 5) $fatal(1, "latest decision %0d cycles after its hand-over", n_late_max);

    // blank_restart: a restart right after a captured beat 3, at each delay
    map_channel(8, 8);
    table_commit();
    for (int delay = 1; delay <= 6; delay++) begin
      for (int mode = 0; mode < 2; mode++) begin
        decision_delay(delay, delay);
        decision_mode = mode == 0 ? ValueSet : ValueAlternate;
        push_spectrum(KindClean, 0);
        push_spectrum(KindEarly, BeatsPerChannel);
        push_spectrum(KindEarly, BeatsPerChannel * 9);
        push_spectrum(KindClean, 0);
        drain();
      end
    end
    if (n_stale_over_new == 0) $fatal(1, "no decision after the new capture of its slot");

    // blank_restart_unmapped: the restart's boundary unmaps the restarted channel
    for (int delay = 1; delay <= 6; delay++) begin
      int early;
      map_channel(0, 7);
      table_commit();
      decision_delay(delay, delay);
      decision_mode = ValueSet;
      push_spectrum(KindClean, 0);
      early = stim_q.size();
      push_spectrum(KindEarly, BeatsPerChannel);
      stim_q[early+1].port.wr = 1'b1;
      stim_q[early+1].port.wr_channel = 0;
      stim_q[early+1].port.wr_map = 1'b0;
      stim_q[early+2].port.commit = 1'b1;
      push_spectrum(KindClean, 0);
      push_spectrum(KindClean, 0);
      drain();
      if (m_active[0].map) $fatal(1, "channel 0 still mapped");
    end
    map_channel(0, 7);
    table_commit();
    decision_delay(1, 6);

    // blank_across_overrun: a blanked spectrum waits through overruns, then quiet ones
    acm_hold_min = 2500;
    acm_hold_max = 4000;
    begin
      int overruns_before;
      int blanked_before;
      overruns_before = n_overruns;
      blanked_before  = n_overrun_blanked;
      for (int n = 0; n < 12; n++) begin
        decision_mode = n % 3 == 0 ? ValueSet : ValueClear;
        push_spectrum(KindClean, 0);
        drain();
      end
      if (n_overruns == overruns_before || n_overrun_blanked == blanked_before)
        $fatal(1, "no blanked half handed over after an overrun");
    end
    decision_mode = ValueRandom;

    // random spectra with table traffic
    acm_hold_min = 20;
    acm_hold_max = 2000;
    random_source::clip_permille = 8;
    random_csr = 1;
    random_spectra(NumRandomSpectra / 2);

    // reset in the middle of a spectrum
    gap_mode = 0;
    push_spectrum(KindEarly, 600);
    do_reset(3);
    push_garbage(50);
    push_spectrum(KindClean, 0);
    drain();
    for (int c = 0; c < 64; c++) table_write(c, 1'b1, c % NumSlots, -1);
    table_commit();
    decision_skip_permille = 100;
    random_spectra(NumRandomSpectra / 2);
    push_idle(10);
    drain();

    // blank_reset: reset with a decision on its way
    random_csr = 0;
    map_channel(7, 7);
    table_commit();
    acm_hold_min = 0;
    acm_hold_max = 50;
    gap_mode = 0;
    decision_delay(6, 6);
    push_spectrum(KindClean, 0);
    push_spectrum(KindClean, 0);
    push_spectrum(KindEarly, BeatsPerChannel * 8);
    do_reset(2);
    if (n_reset_dropped == 0) $fatal(1, "no decision cut by reset");
    push_garbage(20);
    push_spectrum(KindClean, 0);
    push_idle(10);
    drain();

    $display("boundaries %0d, hand-overs %0d, overruns %0d, aborts %0d, rejects %0d, remaps %0d",
             n_boundaries, n_handovers, n_overruns, n_aborts, n_rejects, n_remaps);
    $display("errors: early %0d, missing %0d, channel %0d; early on a channel edge %0d", n_err[1],
             n_err[2], n_err[3], n_early_channel_edge);
    $display("snapshot reads %0d, valid tags %0d, clipped beats %0d, clears on an event %0d",
             n_reads, n_valid_tags, n_clipped_beats, n_clear_hits);
    $display("channel errors between spectra %0d, cycles %0d, record captures %0d",
             n_channel_err_idle, cycle_count, n_captures);
    $display("carried marks set again at their hand-over and kept %0d", n_renewed);
    $display("decisions %0d, blanked %0d; after the hand-over %0d, blanked %0d, latest %0d cycles",
             n_decisions, n_blanked, n_late_decisions, n_late_blanked, n_late_max);
    $display("decisions of a restarted capture: dropped %0d, after the new capture %0d",
             n_stale_dropped, n_stale_over_new);
    $display("decisions cut by reset %0d, hand-overs after an overrun %0d with %0d blanked tags",
             n_reset_dropped, n_overrun_handovers, n_overrun_blanked);
    if (n_err[1] == 0 || n_err[2] == 0 || n_err[3] == 0 || n_early_channel_edge == 0 ||
        n_handovers < 10 || n_overruns == 0 || n_rejects == 0 || n_clear_hits == 0 ||
        n_reads == 0 || n_channel_err_idle == 0 || n_captures == 0 || n_renewed == 0 ||
        n_late_blanked == 0 || n_stale_dropped == 0 || n_stale_over_new == 0 ||
        n_reset_dropped == 0 || n_overrun_blanked == 0) begin
      $fatal(1, "scenario coverage incomplete");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
