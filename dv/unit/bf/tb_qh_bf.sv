module tb_qh_bf;
  import qh_pkg::*;

  localparam int unsigned Seed = 32'h0b0f_5eed;
  localparam longint MaxCycles = 64'd4_000_000;
  localparam int DrainLimit = 100_000;

  // first pair of a spectrum reaches admission this many cycles after the
  // beat interface presents channel 0 beat 3, give or take the tolerance
  localparam longint DecisionLatency = 12;
  localparam longint Tolerance = 3;
  localparam int AdmitRoom = OutFifoDepth - OutBeatsPerSpectrum;
  localparam int HoldPopped = OutBeatsPerSpectrum - AdmitRoom;
  localparam longint AdmitLimit = longint'(AdmitRoom);
  localparam int OutBeatsPerChannel = NumBeams / 2;
  localparam int MarkCapacity = AdmitRoom / OutBeatsPerChannel + 1;
  localparam int HistoryLength = 64;
  localparam longint HistoryDepth = longint'(HistoryLength);

  typedef enum int {
    GapNone,
    GapNominal,
    GapSparse,
    GapBurst
  } gap_e;

  typedef enum int {
    ReadyAlways,
    ReadyRandom,
    ReadyLow,
    ReadyBudget
  } ready_e;

  typedef enum int {
    SpecPending,
    SpecAdmitted,
    SpecRefused,
    SpecEmpty
  } spec_state_e;

  typedef enum int {
    AbortNone,
    AbortWithSos,
    AbortAlone
  } abort_e;

  class spectrum_c;
    longint unsigned beats[$];
    bit closed;
    bit aborted;
    longint decision_cycle;
    spec_state_e state;
    bit drop_flag;

    function new();
      closed = 1'b0;
      aborted = 1'b0;
      decision_cycle = -1;
      state = SpecPending;
      drop_flag = 1'b0;
    endfunction
  endclass

  typedef struct {
    longint unsigned data;
    bit last;
    bit [1:0] user;
  } axis_beat_t;

  logic clk;
  logic rst_n;

  qh_beat_if beat ();
  qh_wread_if wread ();
  qh_bf_csr_if csr ();

  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [AxisOutDataWidth-1:0] m_axis_tdata;
  logic m_axis_tlast;
  logic [AxisOutUserWidth-1:0] m_axis_tuser;

  qh_bf u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .beat         (beat),
      .wread        (wread),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .csr          (csr)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // weight table
  int w_re[NumChannels][NumBeams][NumInputs];
  int w_im[NumChannels][NumBeams][NumInputs];
  int shift_of[NumChannels][NumBeams];
  bit loaded[NumChannels];

  // stimulus and model state
  longint cycle;
  bit pending_sos_abort;
  ready_e ready_mode;
  int ready_percent;
  int pop_budget;
  int sample_mode;

  spectrum_c spectra[$];
  spectrum_c current;
  bit model_open;
  int sample_re[NumInputs];
  int sample_im[NumInputs];
  int decided;
  int summed;
  longint admitted_total;
  bit drop_pending;
  int out_index;
  int out_beat;
  axis_beat_t received[$];
  longint pops_total;
  longint pop_history[HistoryLength];

  // expected and seen event counts since the last reset
  int expect_refused;
  int expect_sent;
  int expect_aborted;
  int seen_drop;
  int seen_sent;
  int seen_aborted;
  int delivered_spectra;
  int max_count;
  int max_marks;
  bit mark_full_seen;
  bit boundary_hit;

  // behavioural weight store, fixed latency
  typedef struct packed {
    logic valid;
    channel_t channel;
    beat_t beat;
  } wreq_t;

  wreq_t wpipe[WeightReadLatency-1];

  function automatic weight_row_t make_row(int channel, int index);
    weight_row_t row;
    for (int b = 0; b < NumBeams; b++) begin
      for (int j = 0; j < InputsPerBeat; j++) begin
        if (loaded[channel]) begin
          row[b*InputsPerBeat+j].re = WeightWidth'(w_re[channel][b][index*InputsPerBeat+j]);
          row[b*InputsPerBeat+j].im = WeightWidth'(w_im[channel][b][index*InputsPerBeat+j]);
        end else begin
          row[b*InputsPerBeat+j] = weight_t'($urandom);
        end
      end
    end
    return row;
  endfunction

  // only beat 3 carries the channel's shift word, the others carry noise
  function automatic shift_word_t make_shift(int channel, int index);
    shift_word_t word;
    for (int b = 0; b < NumBeams; b++) begin
      if (loaded[channel] && index == BeatsPerChannel - 1) begin
        word[b] = shift_t'(shift_of[channel][b]);
      end else begin
        word[b] = shift_t'($urandom);
      end
    end
    return word;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < WeightReadLatency - 1; k++) begin
        wpipe[k] <= '0;
      end
      wread.rvalid <= 1'b0;
    end else begin
      wpipe[0] <= '{valid: wread.req, channel: wread.channel, beat: wread.beat};
      for (int k = 1; k < WeightReadLatency - 1; k++) begin
        wpipe[k] <= wpipe[k-1];
      end
      wread.rvalid <= wpipe[WeightReadLatency-2].valid;
      wread.row <= make_row(
          int'(wpipe[WeightReadLatency-2].channel), int'(wpipe[WeightReadLatency-2].beat)
      );
      wread.shift <= make_shift(
          int'(wpipe[WeightReadLatency-2].channel), int'(wpipe[WeightReadLatency-2].beat)
      );
      wread.loaded <= loaded[wpipe[WeightReadLatency-2].channel];
    end
  end

  // reference beams, direct four-multiply form
  function automatic int scale_ref(longint value, int shift);
    longint result;
    result = value;
    if (shift > 0) begin
      result = (result + (64'sd1 <<< (shift - 1))) >>> shift;
    end
    if (result > 32767) result = 32767;
    if (result < -32768) result = -32768;
    return int'(result);
  endfunction

  task automatic expect_channel(int channel);
    longint re;
    longint im;
    longint wr;
    longint wi;
    int beam_re[NumBeams];
    int beam_im[NumBeams];
    longint unsigned word;
    for (int b = 0; b < NumBeams; b++) begin
      re = 0;
      im = 0;
      if (loaded[channel]) begin
        for (int i = 0; i < NumInputs; i++) begin
          wr = longint'(w_re[channel][b][i]);
          wi = longint'(w_im[channel][b][i]);
          re += wr * sample_re[i] + wi * sample_im[i];
          im += wr * sample_im[i] - wi * sample_re[i];
        end
      end
      beam_re[b] = scale_ref(re, shift_of[channel][b]);
      beam_im[b] = scale_ref(im, shift_of[channel][b]);
    end
    for (int m = 0; m < NumBeams / 2; m++) begin
      word = {16'(beam_im[2*m+1]), 16'(beam_re[2*m+1]), 16'(beam_im[2*m]), 16'(beam_re[2*m])};
      current.beats.push_back(word);
    end
  endtask

  // admission as the rule states it: everything earlier spectra put into the
  // fifo or the hold and not yet popped must leave room for a whole spectrum
  task automatic decide(spectrum_c spectrum);
    longint used;
    bit any_admit;
    bit any_refuse;
    while (summed < decided) begin
      if (spectra[summed].state == SpecAdmitted) begin
        if (!spectra[summed].closed)
          $fatal(1, "tb: spectrum %0d decided before its predecessor closed", decided);
        admitted_total += longint'(spectra[summed].beats.size());
      end
      summed++;
    end
    any_admit  = 1'b0;
    any_refuse = 1'b0;
    for (
        longint t = spectrum.decision_cycle - Tolerance;
        t <= spectrum.decision_cycle + Tolerance;
        t++
    ) begin
      used = admitted_total - pop_history[int'(t%HistoryDepth)];
      if (used <= AdmitLimit) any_admit = 1'b1;
      else any_refuse = 1'b1;
    end
    if (any_admit && any_refuse) begin
      $fatal(1, "tb: spectrum %0d decided too near the admission limit for this scenario", decided);
    end
    if (any_admit) begin
      spectrum.state = SpecAdmitted;
      spectrum.drop_flag = drop_pending;
      drop_pending = 1'b0;
    end else begin
      spectrum.state = SpecRefused;
      drop_pending   = 1'b1;
      expect_refused++;
    end
  endtask

  task automatic compare_received();
    spectrum_c spectrum;
    axis_beat_t seen;
    bit last;
    bit [1:0] user;
    while (received.size() > 0) begin
      while (out_index < decided && spectra[out_index].state != SpecAdmitted) begin
        out_index++;
        out_beat = 0;
      end
      if (out_index >= decided) begin
        return;
      end
      spectrum = spectra[out_index];
      if (out_beat >= spectrum.beats.size() ||
          (!spectrum.closed && out_beat == spectrum.beats.size() - 1)) begin
        return;
      end
      last = spectrum.closed && out_beat == spectrum.beats.size() - 1;
      user = {last && spectrum.aborted, out_beat == 0 && spectrum.drop_flag};
      seen = received.pop_front();
      if (seen.data != spectrum.beats[out_beat] || seen.last != last || seen.user != user) begin
        $fatal(1, "tb: spectrum %0d beat %0d is %016h last %0d user %0d, expected %016h %0d %0d",
               out_index, out_beat, seen.data, seen.last, seen.user, spectrum.beats[out_beat],
               last, user);
      end
      out_beat++;
      if (last) begin
        delivered_spectra++;
        out_index++;
        out_beat = 0;
      end
    end
  endtask

  task automatic model_reset();
    spectra.delete();
    received.delete();
    model_open = 1'b0;
    decided = 0;
    summed = 0;
    admitted_total = 0;
    drop_pending = 1'b0;
    out_index = 0;
    out_beat = 0;
    pops_total = 0;
    for (int k = 0; k < HistoryLength; k++) pop_history[k] = 0;
    expect_refused = 0;
    expect_sent = 0;
    expect_aborted = 0;
    seen_drop = 0;
    seen_sent = 0;
    seen_aborted = 0;
  endtask

  // monitor, model and scoreboard, all on sampled values
  always @(posedge clk) begin
    if (cycle > MaxCycles) $fatal(1, "tb: watchdog at cycle %0d", cycle);

    if (!rst_n) begin
      if (m_axis_tvalid) $fatal(1, "tb: tvalid in reset");
      model_reset();
    end else begin
      pop_history[int'(cycle%HistoryDepth)] = pops_total;

      // weight read issued with the beat
      if (wread.req !== beat.valid) $fatal(1, "tb: weight read does not follow the beat");
      if (beat.valid && (wread.channel != beat.channel || wread.beat != beat.beat ||
                         wread.sos != beat.sos || wread.slot_hit != beat.slot_hit ||
                         wread.slot != beat.slot)) begin
        $fatal(1, "tb: weight read fields differ from the beat");
      end

      // spectra as the beat interface defines them
      if (beat.abort && model_open) begin
        current.closed = 1'b1;
        current.aborted = 1'b1;
        model_open = 1'b0;
        expect_aborted++;
      end
      if (beat.valid) begin
        if (beat.sos) begin
          current = new();
          spectra.push_back(current);
          model_open = 1'b1;
        end
        for (int j = 0; j < InputsPerBeat; j++) begin
          sample_re[int'(beat.beat)*InputsPerBeat+j] = int'(beat.data[j].re);
          sample_im[int'(beat.beat)*InputsPerBeat+j] = int'(beat.data[j].im);
        end
        if (model_open && beat.beat == beat_t'(BeatsPerChannel - 1)) begin
          expect_channel(int'(beat.channel));
          if (beat.channel == '0) current.decision_cycle = cycle + DecisionLatency;
          if (beat.channel == channel_t'(NumChannels - 1)) begin
            current.closed = 1'b1;
            model_open = 1'b0;
          end
        end
      end

      // admission decisions in spectrum order
      while (decided < spectra.size()) begin
        if (spectra[decided].beats.size() == 0) begin
          if (!spectra[decided].closed) break;
          spectra[decided].state = SpecEmpty;
        end else begin
          if (cycle < spectra[decided].decision_cycle + Tolerance) break;
          decide(spectra[decided]);
        end
        decided++;
      end

      // output
      if (m_axis_tvalid && m_axis_tready) begin
        received.push_back('{data: m_axis_tdata, last: m_axis_tlast, user: m_axis_tuser});
        pops_total++;
      end
      compare_received();

      if (csr.drop) seen_drop++;
      if (csr.sent) seen_sent++;
      if (csr.aborted) seen_aborted++;

      // white-box view of the fill level, to prove the hold case is reached
      if (int'(u_dut.u_out.fifo_count) > max_count) max_count = int'(u_dut.u_out.fifo_count);
      if (int'(u_dut.u_out.mark_count) > max_marks) max_marks = int'(u_dut.u_out.mark_count);
      if (u_dut.u_out.mark_full) mark_full_seen = 1'b1;
      if (u_dut.u_out.start && u_dut.u_out.hold_valid && u_dut.u_out.hold.last &&
          int'(u_dut.u_out.fifo_count) + 2 >= AdmitRoom &&
          int'(u_dut.u_out.fifo_count) + 1 <= AdmitRoom + 1) begin
        boundary_hit = 1'b1;
      end
    end
    cycle++;
  end

  // an admitted spectrum counts as sent only once it has closed complete,
  // so the count is taken at drain time
  function automatic int sent_expected();
    int count;
    count = 0;
    foreach (spectra[k]) begin
      if (spectra[k].state == SpecAdmitted && !spectra[k].aborted) count++;
    end
    return count;
  endfunction

  // output ready
  always @(posedge clk) begin
    if (m_axis_tvalid && m_axis_tready && rst_n && pop_budget > 0) pop_budget--;
    case (ready_mode)
      ReadyAlways: m_axis_tready <= 1'b1;
      ReadyRandom: m_axis_tready <= $urandom_range(99) < ready_percent;
      ReadyLow: m_axis_tready <= 1'b0;
      default:
      m_axis_tready <= pop_budget > 1 || (pop_budget == 1 && !(m_axis_tvalid && m_axis_tready));
    endcase
  end

  // stimulus
  function automatic beat_data_t random_data();
    beat_data_t data;
    for (int j = 0; j < InputsPerBeat; j++) begin
      if (sample_mode == 1) begin
        data[j].re = $urandom_range(1) == 1 ? SampleWidth'(-128) : SampleWidth'(127);
        data[j].im = $urandom_range(1) == 1 ? SampleWidth'(-128) : SampleWidth'(127);
      end else begin
        data[j] = sample_t'($urandom);
      end
    end
    return data;
  endfunction

  task automatic put(bit valid, int channel, int index, bit sos, bit abort);
    beat.valid <= valid;
    beat.data <= random_data();
    beat.channel <= valid ? channel_t'(channel) : channel_t'($urandom);
    beat.beat <= valid ? beat_t'(index) : beat_t'($urandom);
    beat.sos <= valid ? sos : 1'($urandom);
    beat.slot_hit <= 1'($urandom);
    beat.slot <= slot_t'($urandom);
    beat.abort <= abort;
    @(posedge clk);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) put(1'b0, 0, 0, 1'b0, 1'b0);
  endtask

  task automatic gaps(gap_e mode);
    case (mode)
      GapNominal: while ($urandom_range(2) == 0) idle(1);
      GapSparse: while ($urandom_range(3) != 0) idle(1);
      GapBurst: if ($urandom_range(63) == 0) idle($urandom_range(1, 40));
      default: ;
    endcase
  endtask

  // beats start to stop-1 of a spectrum, then the abort if one is asked for
  task automatic send_spectrum(gap_e mode, int stop = BeatsPerSpectrum, abort_e abort = AbortNone,
                               int start = 0);
    for (int p = start; p < stop; p++) begin
      gaps(mode);
      put(1'b1, p / BeatsPerChannel, p % BeatsPerChannel, p == 0, p == 0 && pending_sos_abort);
      if (p == 0) pending_sos_abort = 1'b0;
    end
    if (abort == AbortWithSos) begin
      pending_sos_abort = 1'b1;
    end else if (abort == AbortAlone) begin
      put(1'b0, 0, 0, 1'b0, 1'b1);
    end
  endtask

  task automatic randomize_table(int weight_mode, int loaded_percent);
    for (int c = 0; c < NumChannels; c++) begin
      loaded[c] = $urandom_range(99) < loaded_percent;
      for (int b = 0; b < NumBeams; b++) begin
        shift_of[c][b] = $urandom_range(15);
        for (int i = 0; i < NumInputs; i++) begin
          if (weight_mode == 1) begin
            w_re[c][b][i] = $urandom_range(1) == 1 ? -2048 : 2047;
            w_im[c][b][i] = $urandom_range(1) == 1 ? -2048 : 2047;
          end else if (weight_mode == 2) begin
            w_re[c][b][i] = -2048;
            w_im[c][b][i] = -2048;
          end else begin
            w_re[c][b][i] = $urandom_range(4095) - 2048;
            w_im[c][b][i] = $urandom_range(4095) - 2048;
          end
        end
      end
    end
  endtask

  // every spectrum accounted for, then the counters
  task automatic drain(string phase);
    int waited;
    waited = 0;
    pending_sos_abort = 1'b0;
    while (model_open || decided < spectra.size() || out_index < spectra.size() ||
           received.size() > 0 || m_axis_tvalid) begin
      while (out_index < decided && spectra[out_index].state != SpecAdmitted) begin
        out_index++;
        out_beat = 0;
      end
      if (!(model_open || decided < spectra.size() || out_index < spectra.size() ||
            received.size() > 0 || m_axis_tvalid)) begin
        break;
      end
      idle(1);
      waited++;
      if (waited > DrainLimit) begin
        $fatal(1,
               "tb: %s did not drain (decided %0d of %0d, delivered up to %0d, %0d beats waiting)",
               phase, decided, spectra.size(), out_index, received.size());
      end
    end
    idle(20);
    expect_sent = sent_expected();
    if (seen_drop != expect_refused || seen_sent != expect_sent ||
        seen_aborted != expect_aborted) begin
      $fatal(1, "tb: %s events drop %0d sent %0d aborted %0d, expected %0d %0d %0d", phase,
             seen_drop, seen_sent, seen_aborted, expect_refused, expect_sent, expect_aborted);
    end
    $display("tb: %s done at cycle %0d: %0d spectra, %0d delivered, %0d refused, %0d aborted",
             phase, cycle, spectra.size(), delivered_spectra, expect_refused, expect_aborted);
  endtask

  task automatic do_reset(int cycles);
    rst_n <= 1'b0;
    ready_mode = ReadyRandom;
    ready_percent = 50;
    repeat (cycles) put(1'b0, 0, 0, 1'b0, 1'b0);
    rst_n <= 1'b1;
  endtask

  // admission at exactly the limit: spectrum a fills the fifo, exactly
  // popped beats leave, and b follows a back to back with ready low
  task automatic hold_case(int popped, int gap, bit expect_admit);
    int refused_before;
    ready_mode = ReadyBudget;
    pop_budget = popped;
    max_count = 0;
    boundary_hit = 1'b0;
    refused_before = expect_refused;
    send_spectrum(GapNone);
    idle(gap);
    send_spectrum(GapNone);
    idle(200);
    if (pop_budget != 0) $fatal(1, "tb: hold case popped too few beats");
    if (expect_admit && (expect_refused != refused_before ||
                         max_count != 2 * OutBeatsPerSpectrum - popped)) begin
      $fatal(1, "tb: hold case %0d should admit and fill the fifo (fill %0d)", popped, max_count);
    end
    if (!expect_admit && expect_refused != refused_before + 1) begin
      $fatal(1, "tb: hold case %0d should refuse", popped);
    end
    if (gap == 0 && popped != 0 && !boundary_hit)
      $fatal(1, "tb: hold case %0d missed the held last beat", popped);
    ready_mode = ReadyAlways;
    while (m_axis_tvalid) idle(1);
    send_spectrum(GapNominal);
    drain($sformatf("hold case %0d gap %0d", popped, gap));
  endtask

  // The most spectra admission lets into the fifo at once. A full spectrum
  // drains four beats at a time while one-channel aborted spectra alternate
  // with refused ones, so each of them carries both the drop flag and the
  // error terminator, and every admission meets the limit exactly.
  task automatic mark_capacity_case();
    int refused_before;
    ready_mode = ReadyBudget;
    pop_budget = 0;
    max_marks = 0;
    mark_full_seen = 1'b0;
    refused_before = expect_refused;
    send_spectrum(GapNone);
    idle(40);
    for (int k = 0; k < MarkCapacity; k++) begin
      send_spectrum(GapNone, BeatsPerChannel, AbortWithSos);
      idle(30);
      pop_budget = k == 0 ? AdmitRoom : OutBeatsPerChannel;
      while (pop_budget > 0) idle(1);
      idle(4);
      send_spectrum(GapNone, BeatsPerChannel, AbortWithSos);
      idle(30);
    end
    send_spectrum(GapNone, BeatsPerChannel, AbortWithSos);
    idle(30);
    if (max_marks != MarkCapacity || !mark_full_seen ||
        expect_refused != refused_before + MarkCapacity + 1) begin
      $fatal(1, "tb: capacity case held %0d spectra (full %0d) and refused %0d, expected %0d",
             max_marks, mark_full_seen, expect_refused - refused_before, MarkCapacity + 1);
    end
    ready_mode = ReadyAlways;
    idle(20);
    send_spectrum(GapNominal);
    drain("marker queue at capacity");
  endtask

  initial begin
    void'($urandom(Seed));
    cycle = 0;
    pending_sos_abort = 1'b0;
    sample_mode = 0;
    pop_budget = 0;
    max_count = 0;
    max_marks = 0;
    mark_full_seen = 1'b0;
    delivered_spectra = 0;
    ready_mode = ReadyRandom;
    ready_percent = 50;
    beat.valid = 1'b0;
    beat.abort = 1'b0;
    rst_n = 1'b0;
    randomize_table(0, 80);
    model_reset();
    do_reset(8);

    // bit-exact spectra at one beat a cycle
    ready_mode = ReadyAlways;
    for (int k = 0; k < 3; k++) send_spectrum(GapNone);
    drain("peak rate");

    // gaps of every kind with a slow reader
    ready_mode = ReadyRandom;
    ready_percent = 90;
    send_spectrum(GapNominal);
    send_spectrum(GapSparse);
    send_spectrum(GapBurst);
    idle(3);
    send_spectrum(GapNone);
    drain("gaps");

    // full-scale weights and samples, saturation on both rails
    randomize_table(1, 90);
    sample_mode = 1;
    ready_mode  = ReadyAlways;
    send_spectrum(GapNone);
    randomize_table(2, 90);
    send_spectrum(GapNone);
    sample_mode = 0;
    randomize_table(0, 70);
    send_spectrum(GapNone);
    drain("full scale");

    // an abort after every beat position, at one beat a cycle
    for (int p = 1; p < BeatsPerSpectrum; p++) begin
      if (p % 5 == 0) begin
        send_spectrum(GapNone, p, AbortAlone);
        if (p % 3 == 0) put(1'b0, 0, 0, 1'b0, 1'b1);
      end else begin
        send_spectrum(GapNone, p, AbortWithSos);
      end
    end
    send_spectrum(GapNone);
    drain("aborts");

    // random aborts and stray aborts with a slow reader
    ready_mode = ReadyRandom;
    ready_percent = 85;
    for (int k = 0; k < 12; k++) begin
      if ($urandom_range(2) == 0) begin
        send_spectrum(GapNominal, $urandom_range(1, BeatsPerSpectrum - 1), $urandom_range(1
                      ) == 1 ? AbortWithSos : AbortAlone);
      end else begin
        send_spectrum(GapNominal);
        if ($urandom_range(3) == 0) put(1'b0, 0, 0, 1'b0, 1'b1);
      end
    end
    send_spectrum(GapNominal);
    drain("random aborts");

    // nominal rate against 80% random ready, nothing dropped
    ready_mode = ReadyRandom;
    ready_percent = 80;
    max_count = 0;
    for (int k = 0; k < 1000; k++) send_spectrum(GapNominal);
    drain("ready at 80%");
    if (expect_refused != 0) $fatal(1, "tb: spectra dropped at 80%% ready");
    $display("tb: highest fifo fill at 80%% ready %0d", max_count);

    // a long stall drops whole spectra, one of them also aborted, and the
    // next delivered spectrum carries the flag
    ready_mode = ReadyLow;
    send_spectrum(GapNominal);
    send_spectrum(GapNominal);
    send_spectrum(GapNominal, 500, AbortAlone);
    send_spectrum(GapNominal);
    send_spectrum(GapNominal, 512);
    ready_mode = ReadyAlways;
    send_spectrum(GapNominal, BeatsPerSpectrum, AbortNone, 512);
    for (int k = 0; k < 3; k++) send_spectrum(GapNominal);
    drain("long stall");
    if (expect_refused < 3) $fatal(1, "tb: long stall dropped too little");

    // admission with the previous spectrum's last beat in the hold
    hold_case(HoldPopped, 0, 1'b1);
    hold_case(HoldPopped - 1, 0, 1'b0);
    hold_case(HoldPopped + 1, 0, 1'b1);
    hold_case(HoldPopped, 1, 1'b1);
    hold_case(HoldPopped - 1, 2, 1'b0);
    hold_case(0, 0, 1'b0);

    mark_capacity_case();

    // reset with a part-full fifo and a spectrum in flight, then a beat in
    // the first cycle out of reset
    ready_mode = ReadyRandom;
    ready_percent = 40;
    send_spectrum(GapNone);
    send_spectrum(GapNone, 700);
    do_reset(4);
    ready_mode = ReadyAlways;
    send_spectrum(GapNone);
    send_spectrum(GapNominal);
    drain("reset in traffic");

    $display("TEST PASSED");
    $finish;
  end

endmodule
