module tb_qh_blank;
  import qh_pkg::*;

  localparam int unsigned Seed = 32'hb1a4_7e57;
  localparam int unsigned MaxLatency = 6;
  localparam int unsigned NumRandomSpectra = 4000;
  localparam int unsigned WatchdogCycles = 4_000_000;
  localparam int unsigned MappedChannels = 48;
  localparam longint KeptMax = 1 << 15;
  localparam int BurstThreshold[4] = '{'h40, 'h40, 'h80, 'h80};
  localparam int BurstCount[4] = '{7, 5, 96, 13};

  typedef enum int {
    EventBlanked,
    EventReseed
  } event_e;

  typedef enum int {
    StepDisabled,
    StepSeeded,
    StepKept,
    StepBlanked,
    StepReseeded
  } step_e;

  typedef enum int {
    SeedOnEnable,
    SeedOnRemap,
    SeedOnReseed
  } seed_kind_e;

  typedef enum int {
    EndComplete,
    EndEarlySos,
    EndChannelError
  } end_e;

  typedef struct {
    int     slot;
    bit     half;
    bit     blanked;
    longint cycle;
  } decision_t;

  typedef struct {
    event_e kind;
    longint cycle;
  } event_t;

  // inputs of one cycle
  typedef struct {
    bit                  rst_n;
    bit                  valid;
    bit                  sos;
    bit                  abort;
    int                  channel;
    int                  beat;
    beat_data_t          data;
    bit                  slot_hit;
    int                  slot;
    logic [NumSlots-1:0] remap;
    bit                  capture;
    bit                  capture_half;
    blank_cfg_t          cfg;
  } drive_t;

  logic clk;
  logic rst_n;

  qh_beat_if beat ();
  qh_slotmap_if slotmap ();
  qh_blank_if blank ();
  qh_blank_csr_if csr ();

  qh_blank u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .beat   (beat),
      .slotmap(slotmap),
      .blank  (blank),
      .csr    (csr)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // the unit reads no other field of the slot map
  assign slotmap.mapped = '0;
  assign slotmap.channel = '0;
  assign slotmap.gen = '0;

  longint now;

  // reference detectors
  longint m_mean[NumSlots];
  longint m_kept[NumSlots];
  int m_hold[NumSlots];
  int m_run[NumSlots];
  bit m_seeded[NumSlots];
  blank_cfg_t m_spec_cfg;
  step_e m_step[NumSlots];

  // reference framing of the snapshot in progress
  bit m_open;
  int m_slot;
  int m_next;
  longint m_power;
  blank_cfg_t m_cfg;

  // what the unit must still show
  decision_t want_decision[$];
  event_t want_event[$];

  // statistics
  int n_snapshots;
  int n_seed;
  int n_keep;
  int n_kept_max;
  int n_blank_detect;
  int n_blank_hold;
  int n_reseed;
  int n_floor;
  int n_disabled;
  int n_decision;
  int n_blank_uncaptured;
  int n_forward;
  int n_remap_in_flight;
  int n_enable_in_flight;
  int n_param_in_flight;
  int n_reset;
  int n_zero_power;
  int n_full_power;
  int n_compare;
  int n_seed_on_burst;
  int latency_min;
  int latency_max;
  longint last_end[NumSlots];
  longint last_any_end;

  function automatic bit pick(int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  function automatic int bit_length(longint value);
    int length = 0;
    for (int b = 0; b < 63; b++) begin
      if (value[b]) length = b + 1;
    end
    return length;
  endfunction

  function automatic longint beat_power(beat_data_t data);
    longint sum = 0;
    for (int j = 0; j < InputsPerBeat; j++) begin
      sum += longint'(data[j].re) * longint'(data[j].re) + longint'(data[j].im) * longint'(data[j].im);
    end
    return sum;
  endfunction

  // reference model, one snapshot at a time
  function automatic void unseed(int s);
    m_seeded[s] = 0;
    m_mean[s] = 0;
    m_kept[s] = 0;
    m_hold[s] = 0;
    m_run[s] = 0;
  endfunction

  function automatic void seed_detector(int s, longint power);
    m_seeded[s] = 1;
    m_mean[s] = power << BlankFracWidth;
    m_kept[s] = 1;
    m_hold[s] = 0;
    m_run[s] = 0;
  endfunction

  function automatic void process(int s, longint power, blank_cfg_t cfg, bit captured, bit half);
    bit blanked = 0;
    bit reseeded = 0;
    n_snapshots++;
    if (power == 0) n_zero_power++;
    if (power == longint'(1) << 20) n_full_power++;
    if (now - last_end[s] == 4) n_forward++;
    last_end[s] = now;
    last_any_end = now;
    m_step[s] = StepKept;
    if (!cfg.enable) begin
      n_disabled++;
      m_step[s] = StepDisabled;
    end else if (!m_seeded[s]) begin
      seed_detector(s, power);
      n_seed++;
      m_step[s] = StepSeeded;
    end else begin
      longint product = longint'(cfg.threshold) * (m_mean[s] >> (BlankMeanWidth - 24));
      bit above_mean = (power << 7) > product;
      bit detect = above_mean && power > longint'(cfg.floor);
      bit candidate = detect || m_hold[s] != 0;
      if (above_mean && !detect && m_hold[s] == 0) n_floor++;
      if (candidate && m_run[s] >= int'(cfg.run_limit)) begin
        seed_detector(s, power);
        reseeded = 1;
        n_reseed++;
        m_step[s] = StepReseeded;
      end else if (candidate) begin
        blanked   = 1;
        m_step[s] = StepBlanked;
        if (detect) n_blank_detect++;
        else n_blank_hold++;
        m_hold[s] = detect ? int'(cfg.hold) : m_hold[s] - 1;
        m_run[s]++;
      end else begin
        int length = bit_length(m_kept[s]);
        int shift = length < int'(cfg.shift) ? length : int'(cfg.shift);
        longint diff = (power << BlankFracWidth) - m_mean[s];
        m_mean[s] = m_mean[s] + (diff >>> shift);
        if (m_kept[s] == KeptMax) n_kept_max++;
        m_kept[s] = m_kept[s] == KeptMax ? KeptMax : m_kept[s] + 1;
        m_run[s]  = 0;
        n_keep++;
      end
    end
    if (captured) want_decision.push_back('{slot: s, half: half, blanked: blanked, cycle: now});
    if (blanked && !captured) n_blank_uncaptured++;
    if (blanked) want_event.push_back('{kind: EventBlanked, cycle: now});
    if (reseeded) want_event.push_back('{kind: EventReseed, cycle: now});
  endfunction

  function automatic void model_reset();
    for (int s = 0; s < NumSlots; s++) begin
      unseed(s);
      last_end[s] = -100;
    end
    m_spec_cfg = '0;
    m_open = 0;
    want_decision.delete();
    want_event.delete();
  endfunction

  function automatic void model_cycle(drive_t d);
    bit boundary = d.valid && d.sos;
    if (!d.rst_n) begin
      model_reset();
      return;
    end
    if (boundary) begin
      bit rise = d.cfg.enable && !m_spec_cfg.enable;
      bit in_flight = now - last_any_end <= longint'(MaxLatency);
      if (in_flight && d.cfg != m_spec_cfg) n_param_in_flight++;
      if (in_flight && rise) n_enable_in_flight++;
      m_spec_cfg = d.cfg;
      for (int s = 0; s < NumSlots; s++) begin
        if (d.remap[s] && now - last_end[s] <= longint'(MaxLatency)) n_remap_in_flight++;
        if (d.remap[s] || rise) unseed(s);
      end
    end
    if (d.abort) m_open = 0;
    if (d.valid) begin
      if (d.beat == 0) begin
        m_open  = d.slot_hit;
        m_slot  = d.slot;
        m_cfg   = m_spec_cfg;
        m_power = 0;
        m_next  = 1;
      end else if (m_open && d.beat == m_next) begin
        m_next++;
      end else begin
        m_open = 0;
      end
      if (m_open) m_power += beat_power(d.data);
      if (m_open && d.beat == BeatsPerChannel - 1) begin
        process(m_slot, m_power, m_cfg, d.capture, d.capture_half);
        m_open = 0;
      end
    end
  endfunction

  // checks of the outputs seen in this cycle
  task automatic check_outputs();
    if (!rst_n) begin
      if (blank.decision || csr.blanked || csr.reseed) $fatal(1, "output pulse in reset");
      return;
    end
    if (blank.decision) begin
      decision_t want;
      int latency;
      if (want_decision.size() == 0)
        $fatal(1, "cycle %0d: decision without a captured snapshot", now);
      want = want_decision.pop_front();
      latency = int'(now - want.cycle);
      if (int'(blank.decision_slot) != want.slot || blank.decision_half != want.half ||
          blank.decision_blanked != want.blanked) begin
        $fatal(1, "cycle %0d: decision slot %0d half %0d blanked %0d, expected %0d %0d %0d", now,
               blank.decision_slot, blank.decision_half, blank.decision_blanked, want.slot,
               want.half, want.blanked);
      end
      if (latency < 1 || latency > int'(MaxLatency)) $fatal(1, "decision latency %0d", latency);
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
      n_decision++;
    end
    if (csr.blanked && csr.reseed) $fatal(1, "cycle %0d: blanked and reseed together", now);
    if (csr.blanked || csr.reseed) begin
      event_t want;
      int latency;
      if (want_event.size() == 0) $fatal(1, "cycle %0d: counter pulse without a snapshot", now);
      want = want_event.pop_front();
      latency = int'(now - want.cycle);
      if (csr.blanked != (want.kind == EventBlanked)) begin
        $fatal(1, "cycle %0d: blanked %0d reseed %0d, expected %s", now, csr.blanked, csr.reseed,
               want.kind.name());
      end
      if (latency < 1 || latency > int'(MaxLatency))
        $fatal(1, "counter pulse latency %0d", latency);
    end
    if (want_decision.size() != 0 && now - want_decision[0].cycle >= longint'(MaxLatency)) begin
      $fatal(1, "cycle %0d: decision for slot %0d of cycle %0d missing", now,
             want_decision[0].slot, want_decision[0].cycle);
    end
    if (want_event.size() != 0 && now - want_event[0].cycle >= longint'(MaxLatency)) begin
      $fatal(1, "cycle %0d: %s pulse of cycle %0d missing", now, want_event[0].kind.name(),
             want_event[0].cycle);
    end
  endtask

  // detector state against the reference, once the pipeline is empty
  task automatic compare_state();
    for (int s = 0; s < NumSlots; s++) begin
      bit seeded = u_dut.u_detect.seeded_q[s];
      if (seeded != m_seeded[s])
        $fatal(1, "slot %0d seeded %0d, expected %0d", s, seeded, m_seeded[s]);
      if (seeded) begin
        longint mean = longint'(u_dut.u_detect.mean_q[s]);
        longint kept = longint'(u_dut.u_detect.kept_q[s]);
        int hold = int'(u_dut.u_detect.hold_q[s]);
        int run = int'(u_dut.u_detect.run_q[s]);
        if (mean != m_mean[s] || kept != m_kept[s] || hold != m_hold[s] || run != m_run[s]) begin
          $fatal(1, "slot %0d state %0d %0d %0d %0d, expected %0d %0d %0d %0d", s, mean, kept,
                 hold, run, m_mean[s], m_kept[s], m_hold[s], m_run[s]);
        end
      end
    end
    n_compare++;
  endtask

  // one cycle: check what the unit shows, then drive and model the next inputs
  task automatic tick(drive_t d);
    @(negedge clk);
    check_outputs();
    rst_n <= d.rst_n;
    beat.valid <= d.valid;
    beat.sos <= d.sos;
    beat.abort <= d.abort;
    beat.channel <= channel_t'(d.channel);
    beat.beat <= beat_t'(d.beat);
    beat.data <= d.data;
    beat.slot_hit <= d.slot_hit;
    beat.slot <= slot_t'(d.slot);
    slotmap.remap <= d.remap;
    blank.capture <= d.capture;
    blank.capture_half <= d.capture_half;
    csr.cfg <= d.cfg;
    model_cycle(d);
    now++;
    if (now > longint'(WatchdogCycles)) $fatal(1, "watchdog: %0d cycles", now);
  endtask

  // stimulus: register values, slot table and power of each slot
  blank_cfg_t cfg_live;
  int table_slot[NumChannels];
  int slot_channel[NumSlots];
  int slot_amplitude[NumSlots];
  int burst_left[NumSlots];
  int burst_amplitude[NumSlots];
  int snap_amplitude[NumSlots];
  bit snap_full[NumSlots];
  bit in_spectrum;
  bit half;
  int gap_percent;
  int capture_percent;
  int cfg_write_percent;
  int last_done_slot;
  bit force_data;
  sample_t forced_sample;

  function automatic drive_t quiet();
    drive_t d;
    d = '{default: 0};
    d.rst_n = 1;
    d.remap = '0;
    d.cfg = cfg_live;
    return d;
  endfunction

  function automatic int amplitude_of_class(int amplitude_class);
    case (amplitude_class)
      0: return 0;
      1: return 3;
      2: return 12;
      3: return 40;
      default: return 128;
    endcase
  endfunction

  function automatic blank_cfg_t random_cfg(bit enable);
    blank_cfg_t cfg;
    cfg.enable = enable;
    case ($urandom_range(
        9
    ))
      0: cfg.threshold = 8'($urandom_range(15));
      1: cfg.threshold = 8'($urandom_range(255));
      default: cfg.threshold = 8'($urandom_range(80, 16));
    endcase
    cfg.shift = 4'($urandom());
    cfg.hold  = pick(20) ? 4'd0 : 4'($urandom());
    case ($urandom_range(
        9
    ))
      0: cfg.run_limit = 8'd0;
      1: cfg.run_limit = 8'($urandom_range(255));
      default: cfg.run_limit = 8'($urandom_range(8, 1));
    endcase
    case ($urandom_range(
        9
    ))
      0: cfg.floor = power_t'($urandom_range(1 << 20));
      1, 2: cfg.floor = power_t'($urandom_range(20000));
      default: cfg.floor = '0;
    endcase
    return cfg;
  endfunction

  // A burst raises a slot's amplitude for a few snapshots, and a step
  // changes it for good.
  function automatic void next_amplitude(int s);
    snap_full[s] = 0;
    if (burst_left[s] > 0) begin
      burst_left[s]--;
      snap_amplitude[s] = burst_amplitude[s];
      return;
    end
    if (pick(10)) begin
      burst_left[s] = $urandom_range(4);
      burst_amplitude[s] = amplitude_of_class($urandom_range(4, 1));
      snap_amplitude[s] = burst_amplitude[s];
      snap_full[s] = pick(10);
      return;
    end
    if (pick(3)) slot_amplitude[s] = amplitude_of_class($urandom_range(4));
    snap_amplitude[s] = slot_amplitude[s];
  endfunction

  function automatic beat_data_t random_data(int amplitude, bit full);
    beat_data_t data;
    for (int j = 0; j < InputsPerBeat; j++) begin
      if (full) begin
        data[j].re = -8'sd128;
        data[j].im = -8'sd128;
      end else if (amplitude == 0) begin
        data[j] = '0;
      end else begin
        data[j].re = 8'($signed($urandom_range(2 * amplitude - 1)) - amplitude);
        data[j].im = 8'($signed($urandom_range(2 * amplitude - 1)) - amplitude);
      end
    end
    return data;
  endfunction

  // a register write at a random cycle, sampled only by the next boundary
  function automatic void live_writes();
    if (pick(cfg_write_percent)) cfg_live = random_cfg(pick(85) ? 1'b1 : !cfg_live.enable);
  endfunction

  task automatic gap();
    while (pick(
        gap_percent
    )) begin
      live_writes();
      tick(quiet());
    end
  endtask

  // remap at a boundary: the chosen slots move to other channels
  function automatic logic [NumSlots-1:0] remap_slots(int count, bit last_too);
    logic [NumSlots-1:0] mask = '0;
    if (last_too && last_done_slot >= 0) mask[last_done_slot] = 1'b1;
    for (int k = 0; k < count; k++) mask[$urandom_range(NumSlots-1)] = 1'b1;
    for (int s = 0; s < NumSlots; s++) begin
      if (mask[s]) begin
        int channel;
        if (slot_channel[s] >= 0) table_slot[slot_channel[s]] = -1;
        slot_channel[s] = -1;
        if (pick(85)) begin
          channel = $urandom_range(MappedChannels - 1);
          if (table_slot[channel] >= 0) slot_channel[table_slot[channel]] = -1;
          table_slot[channel] = s;
          slot_channel[s] = channel;
        end
      end
    end
    return mask;
  endfunction

  // one beat of a channel, as ingest presents it
  task automatic send_beat(int channel, int beat_index, bit sos, bit abort,
                           logic [NumSlots-1:0] remap);
    drive_t d = quiet();
    int s = table_slot[channel];
    d.valid = 1;
    d.sos = sos;
    d.abort = abort;
    d.channel = channel;
    d.beat = beat_index;
    d.slot_hit = s >= 0;
    d.slot = s >= 0 ? s : $urandom_range(NumSlots - 1);
    d.remap = remap;
    if (s >= 0) begin
      if (beat_index == 0) next_amplitude(s);
      d.data = random_data(snap_amplitude[s], snap_full[s]);
      if (force_data) d.data = {InputsPerBeat{forced_sample}};
      if (beat_index == BeatsPerChannel - 1) begin
        d.capture = pick(capture_percent);
        d.capture_half = half;
        last_done_slot = s;
      end
    end else begin
      d.data = random_data(amplitude_of_class($urandom_range(4)), 1'b0);
    end
    tick(d);
  endtask

  // one spectrum from its sos beat, ended after `channels` whole channels and
  // `beats` beats of the next one
  task automatic spectrum(int channels, int beats, end_e ending, logic [NumSlots-1:0] remap,
                          bit new_cfg);
    if (new_cfg) cfg_live = random_cfg(pick(80) ? 1'b1 : !cfg_live.enable);
    half = !half;
    last_done_slot = -1;
    for (int c = 0; c < channels + 1 && c < NumChannels; c++) begin
      for (int b = 0; b < BeatsPerChannel; b++) begin
        if (c == channels && b == beats) break;
        if (c != 0 || b != 0) begin
          gap();
          live_writes();
        end
        if (c == 0 && b == 0) send_beat(0, 0, 1'b1, in_spectrum, remap);
        else send_beat(c, b, 1'b0, 1'b0, '0);
        in_spectrum = 1;
      end
    end
    if (channels >= NumChannels) in_spectrum = 0;
    if (ending == EndChannelError) begin
      drive_t d = quiet();
      d.abort = in_spectrum;
      tick(d);
      in_spectrum = 0;
      repeat ($urandom_range(3)) tick(quiet());
    end
  endtask

  task automatic drain_and_compare();
    repeat (MaxLatency + 4) tick(quiet());
    compare_state();
  endtask

  task automatic reset_cycles(int count);
    drive_t d = quiet();
    d.rst_n = 0;
    repeat (count) tick(d);
    in_spectrum = 0;
    n_reset++;
  endtask

  function automatic void map_channel(int channel, int s);
    if (slot_channel[s] >= 0) table_slot[slot_channel[s]] = -1;
    if (table_slot[channel] >= 0) slot_channel[table_slot[channel]] = -1;
    table_slot[channel] = s;
    slot_channel[s] = channel;
  endfunction

  // A slot on channel 0 and one-channel spectra at one beat a cycle, so that
  // the slot's snapshots end 4 cycles apart. With a spread, the next boundary
  // comes 1 to 7 cycles after the slot's beat 3, so that it meets the
  // snapshot in every stage of the detector.
  task automatic restarts(int count, bit spread, int remap_percent, int cfg_percent,
                          int enable_percent);
    int s = table_slot[0];
    for (int k = 0; k < count; k++) begin
      logic [NumSlots-1:0] remap = '0;
      int beats = spread ? $urandom_range(BeatsPerChannel - 1) : 0;
      if (pick(remap_percent)) remap[s] = 1'b1;
      if (pick(cfg_percent)) cfg_live = random_cfg(1'b1);
      if (pick(enable_percent)) cfg_live.enable = !cfg_live.enable;
      spectrum(1, beats, EndEarlySos, remap, 1'b0);
      if (spread) repeat ($urandom_range(3)) tick(quiet());
    end
  endtask

  // one snapshot of the slot on channel 0 with every sample equal to value
  task automatic fixed_snapshot(sample_t value, logic [NumSlots-1:0] remap);
    force_data = 1;
    forced_sample = value;
    spectrum(1, 0, EndEarlySos, remap, 1'b0);
    force_data = 0;
  endtask

  // A seed taken on a burst of power r S, then `kept` snapshots at the steady
  // power S, then the same burst again, which must be detected exactly when
  // `kept` reaches the count of the specification's table (section False
  // blanking and detection limit). A detection blanks the burst, or re-seeds
  // on it when L is 0. The snapshots are listed first and sent by one loop.
  task automatic seed_on_burst(seed_kind_e kind, int threshold, int shift, sample_t steady,
                               sample_t burst, int kept, int count);
    int s = table_slot[0];
    sample_t values[$];
    int burst_index;
    step_e want;
    cfg_live = '{
        enable: 1'b1,
        threshold: 8'(threshold),
        shift: 4'(shift),
        hold: 4'd0,
        run_limit: kind == SeedOnReseed ? 8'd0 : 8'd8,
        floor: '0
    };
    if (kind == SeedOnReseed) repeat (3) values.push_back(steady);
    if (kind == SeedOnEnable) values.push_back(steady);
    burst_index = values.size();
    values.push_back(burst);
    repeat (kept) values.push_back(steady);
    values.push_back(burst);
    for (int n = 0; n < values.size(); n++) begin
      logic [NumSlots-1:0] remap = '0;
      // the re-seed case starts from a detector seeded on the steady power
      if (n == (kind == SeedOnRemap ? burst_index : 0)) remap[s] = kind != SeedOnEnable;
      if (kind == SeedOnEnable) cfg_live.enable = n >= burst_index;
      fixed_snapshot(values[n], remap);
      if (n == burst_index && m_step[s] != (kind == SeedOnReseed ? StepReseeded : StepSeeded)) begin
        $fatal(1, "%s: no seed on the burst", kind.name());
      end
    end
    want = kept < count ? StepKept : (kind == SeedOnReseed ? StepReseeded : StepBlanked);
    if (m_step[s] != want) begin
      $fatal(1, "%s, T 0x%0h, a %0d, %0d kept snapshots: second burst %s, expected %s",
             kind.name(), threshold, shift, kept, m_step[s].name(), want.name());
    end
    n_seed_on_burst++;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = Seed;
    void'($urandom(seed));
    $display("seed %0d", seed);
    rst_n = 1'b0;
    beat.valid = 1'b0;
    beat.abort = 1'b0;
    slotmap.remap = '0;
    blank.capture = 1'b0;

    now = 0;
    latency_min = 1000;
    latency_max = 0;
    last_any_end = -100;
    cfg_live = '0;
    for (int c = 0; c < NumChannels; c++) table_slot[c] = -1;
    for (int s = 0; s < NumSlots; s++) begin
      slot_channel[s] = -1;
      slot_amplitude[s] = amplitude_of_class($urandom_range(4));
      burst_left[s] = 0;
    end
    for (int s = 0; s < NumSlots; s++)
    map_channel(s == 0 ? 0 : $urandom_range(MappedChannels - 1), s);
    map_channel(NumChannels - 1, 31);
    map_channel(0, 0);
    gap_percent = 0;
    capture_percent = 80;
    cfg_write_percent = 0;
    half = 0;
    in_spectrum = 0;

    // reset, then an sos beat in the first cycle after it
    reset_cycles(3);
    spectrum(4, 0, EndEarlySos, '0, 1'b1);
    drain_and_compare();

    // steady slot with bursts, hold and run limit, at one beat a cycle
    cfg_live = '{
        enable: 1'b1,
        threshold: 8'd48,
        shift: 4'd4,
        hold: 4'd2,
        run_limit: 8'd3,
        floor: '0
    };
    for (int s = 0; s < NumSlots; s++) slot_amplitude[s] = amplitude_of_class(2);
    repeat (60) spectrum($urandom_range(8, 1), 0, EndEarlySos, '0, 1'b0);
    drain_and_compare();

    // snapshots of one slot 4 cycles apart, with bursts
    restarts(400, 0, 0, 5, 0);
    drain_and_compare();

    // remaps, enable edges and parameter changes at the boundary right
    // after the slot's beat 3, and a few cycles later
    for (int spread = 0; spread < 2; spread++) begin
      restarts(300, 1'(spread), 30, 0, 0);
      drain_and_compare();
      restarts(300, 1'(spread), 0, 0, 30);
      drain_and_compare();
      restarts(300, 1'(spread), 0, 40, 0);
      drain_and_compare();
      restarts(400, 1'(spread), 10, 10, 10);
      drain_and_compare();
    end

    // a slot kept long enough to saturate its count
    cfg_live = '{
        enable: 1'b1,
        threshold: 8'd255,
        shift: 4'd15,
        hold: 4'd0,
        run_limit: 8'd0,
        floor: '1
    };
    restarts(int'(KeptMax) + 100, 0, 0, 0, 0);
    drain_and_compare();

    // seeds on a burst, with the counts of the specification's table for
    // T 4 and 8 and r = 10 (steady 3+1j, burst 10) or 100 (steady 12, burst 120)
    for (int n = 0; n < 48; n++) begin
      int row;
      int kept;
      row  = n % 4;
      kept = BurstCount[row] - (n / 4) % 2;
      seed_on_burst(seed_kind_e'(n / 16), BurstThreshold[row], (n / 8) % 2 ? 15 : 7, row % 2 ?
                    '{re: 12, im: 0} : '{re: 3, im: 1}, row % 2 ? '{re: 120, im: 0} :
                    '{re: 10, im: 0}, kept, BurstCount[row]);
    end
    drain_and_compare();

    // the last channel of a whole spectrum at one beat a cycle
    repeat (4) spectrum(NumChannels, 0, EndComplete, '0, 1'b1);
    drain_and_compare();

    // random spectra
    for (int n = 0; n < int'(NumRandomSpectra); n++) begin
      int channels;
      int beats;
      end_e ending;
      logic [NumSlots-1:0] remap;
      beats = 0;
      remap = '0;
      case ($urandom_range(
          19
      ))
        0: channels = NumChannels;
        1, 2, 3: channels = $urandom_range(NumChannels - 1, MappedChannels);
        4, 5, 6, 7, 8, 9, 10, 11: channels = $urandom_range(3, 1);
        default: channels = $urandom_range(MappedChannels, 4);
      endcase
      if (channels < NumChannels) begin
        ending = pick(75) ? EndEarlySos : EndChannelError;
        beats  = pick(60) ? 0 : $urandom_range(BeatsPerChannel - 1, 1);
      end else begin
        ending = EndComplete;
      end
      if (n % 200 == 0) begin
        gap_percent = pick(40) ? 0 : $urandom_range(60, 5);
        capture_percent = $urandom_range(100, 30);
        cfg_write_percent = pick(50) ? 0 : $urandom_range(5);
      end
      if (pick(15)) remap = remap_slots($urandom_range(2), pick(70));
      spectrum(channels, beats, ending, remap, pick(25));
      if (pick(1)) reset_cycles($urandom_range(4, 1));
      if (n % 20 == 19) drain_and_compare();
    end
    drain_and_compare();

    $display("snapshots %0d, seeds %0d, kept %0d, disabled %0d", n_snapshots, n_seed, n_keep,
             n_disabled);
    $display("blanked on detection %0d, on hold %0d, uncaptured %0d, re-seeds %0d", n_blank_detect,
             n_blank_hold, n_blank_uncaptured, n_reseed);
    $display(
        "kept by the floor %0d, kept at the count limit %0d, zero power %0d, full-scale power %0d",
        n_floor, n_kept_max, n_zero_power, n_full_power);
    $display(
        "same slot 4 cycles apart %0d, boundaries with a snapshot in flight: remap %0d, enable %0d, parameters %0d",
        n_forward, n_remap_in_flight, n_enable_in_flight, n_param_in_flight);
    $display("decisions %0d, latency %0d to %0d cycles, resets %0d, state compares %0d",
             n_decision, latency_min, latency_max, n_reset, n_compare);
    $display("seeds on a burst against the specification's counts %0d", n_seed_on_burst);
    if (n_seed == 0 || n_keep == 0 || n_disabled == 0 || n_blank_detect == 0 || n_blank_hold == 0 ||
        n_blank_uncaptured == 0 || n_reseed == 0 || n_floor == 0 || n_kept_max == 0 || n_zero_power == 0 ||
        n_full_power == 0 || n_forward == 0 || n_remap_in_flight == 0 || n_enable_in_flight == 0 ||
        n_param_in_flight == 0 || n_reset < 2 || n_seed_on_burst != 48) begin
      $fatal(1, "coverage short");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
