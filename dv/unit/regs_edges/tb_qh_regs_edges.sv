module tb_qh_regs_edges;
  import qh_pkg::*;
  import qh_regs_pkg::*;

  localparam logic [CountWidth-1:0] CountMax = '1;
  localparam int Seed = 11;
  localparam int Cycles = 40000;
  localparam int ResetCycle = 20000;

  logic clk;
  logic rst_n;
  int   cycle;

  initial begin
    clk = 0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string what);
    $fatal(1, "cycle %0d: %s", cycle, what);
  endtask

  // clip counters

  logic                      clip_valid;
  beat_t                     clip_index;
  logic  [InputsPerBeat-1:0] clip_bits;
  logic  [    SlotWidth-1:0] clip_rd_index;
  logic  [   CountWidth-1:0] clip_rd_count;
  logic                      clip_clear;
  logic  [    SlotWidth-1:0] clip_clear_index;
  logic                      clip_capture;
  logic  [              3:0] clip_pair;
  logic  [ 2*CountWidth-1:0] clip_stats;

  qh_ingest_clip u_clip (
      .clk          (clk),
      .rst_n        (rst_n),
      .beat_valid   (clip_valid),
      .beat_index   (clip_index),
      .beat_clip    (clip_bits),
      .rd_index     (clip_rd_index),
      .rd_count     (clip_rd_count),
      .clear        (clip_clear),
      .clear_index  (clip_clear_index),
      .stats_capture(clip_capture),
      .stats_pair   (clip_pair),
      .stats_data   (clip_stats)
  );

  // event counters and interrupts

  logic                          frame_err;
  frame_err_e                    frame_err_kind;
  logic                          acm_overrun;
  logic                          drop;
  logic                          aborted;
  logic                          sent;
  logic                          commit_applied;
  logic                          commit_discarded;
  logic                          group_done;
  logic                          outcome_valid;
  outcome_e                      outcome;
  logic                          stale;
  slot_t                         stale_slot;
  logic                          solve_done;
  logic       [             3:0] sat_count;
  logic                          export_done;
  logic                          export_skipped;
  logic                          export_truncated;
  logic                          write_error;
  logic                          ring_error;
  logic                          stats_done;
  logic                          stats_skipped;
  logic                          window_timeout;
  logic                          blanked;
  logic                          reseed;
  logic                          wen;
  reg_word_t                     ap_word;
  logic       [            31:0] ap_data;
  logic                          stats_capture;
  logic       [             3:0] stats_pair;
  logic       [2*CountWidth-1:0] stats_data;
  logic       [  CountWidth-1:0] counter_value    [NumCounters];
  logic       [     NumIrqs-1:0] irq_status;
  logic       [     NumIrqs-1:0] irq_enable;
  logic       [    NumSlots-1:0] stale_slots;
  logic                          ring_error_q;
  logic                          irq;

  qh_regs_events u_events (
      .clk             (clk),
      .rst_n           (rst_n),
      .frame_err       (frame_err),
      .frame_err_kind  (frame_err_kind),
      .acm_overrun     (acm_overrun),
      .drop            (drop),
      .aborted         (aborted),
      .sent            (sent),
      .commit_applied  (commit_applied),
      .commit_discarded(commit_discarded),
      .group_done      (group_done),
      .outcome_valid   (outcome_valid),
      .outcome         (outcome),
      .stale           (stale),
      .stale_slot      (stale_slot),
      .solve_done      (solve_done),
      .sat_count       (sat_count),
      .export_done     (export_done),
      .export_skipped  (export_skipped),
      .export_truncated(export_truncated),
      .write_error     (write_error),
      .ring_error      (ring_error),
      .stats_done      (stats_done),
      .stats_skipped   (stats_skipped),
      .window_timeout  (window_timeout),
      .blanked         (blanked),
      .reseed          (reseed),
      .wen             (wen),
      .ap_word         (ap_word),
      .ap_data         (ap_data),
      .stats_capture   (stats_capture),
      .stats_pair      (stats_pair),
      .stats_data      (stats_data),
      .counter_value   (counter_value),
      .irq_status      (irq_status),
      .irq_enable      (irq_enable),
      .stale_slots     (stale_slots),
      .ring_error_q    (ring_error_q),
      .irq             (irq)
  );

  // host port with a register file that answers like the control unit

  logic                     awvalid;
  logic                     awready;
  logic [AxilAddrWidth-1:0] awaddr;
  logic                     wvalid;
  logic                     wready;
  logic [AxilDataWidth-1:0] wdata;
  logic [              3:0] wstrb;
  logic                     bvalid;
  logic                     bready;
  logic [              1:0] bresp;
  logic                     arvalid;
  logic                     arready;
  logic [AxilAddrWidth-1:0] araddr;
  logic                     rvalid;
  logic                     rready;
  logic [AxilDataWidth-1:0] rdata;
  logic [              1:0] rresp;
  logic                     wr_valid;
  logic [AxilAddrWidth-1:0] wr_addr;
  logic [AxilDataWidth-1:0] wr_data;
  logic [              3:0] wr_strb;
  logic                     wr_done;
  logic                     wr_error;
  logic                     rd_valid;
  logic [AxilAddrWidth-1:0] rd_addr;
  logic                     rd_done;
  logic                     rd_error;
  logic [AxilDataWidth-1:0] rd_data;

  qh_regs_axil u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_awaddr (awaddr),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (wstrb),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (bready),
      .s_axil_bresp  (bresp),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_araddr (araddr),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (rready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .wr_valid      (wr_valid),
      .wr_addr       (wr_addr),
      .wr_data       (wr_data),
      .wr_strb       (wr_strb),
      .wr_done       (wr_done),
      .wr_error      (wr_error),
      .rd_valid      (rd_valid),
      .rd_addr       (rd_addr),
      .rd_done       (rd_done),
      .rd_error      (rd_error),
      .rd_data       (rd_data)
  );

  function automatic logic write_fails(logic [AxilAddrWidth-1:0] addr, logic [31:0] data);
    return addr[3] ^ data[0];
  endfunction

  function automatic logic read_fails(logic [AxilAddrWidth-1:0] addr);
    return addr[4] & addr[2];
  endfunction

  function automatic logic [31:0] read_value(logic [AxilAddrWidth-1:0] addr);
    return {addr[11:0], addr} ^ 32'h5a5a_0f0f;
  endfunction

  // writes answer one cycle after the command and reads two cycles after it
  logic wr_done_q;
  logic wr_error_q;
  logic rd_step_q;
  logic rd_done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_done_q <= 1'b0;
      rd_step_q <= 1'b0;
      rd_done_q <= 1'b0;
    end else begin
      wr_done_q <= wr_valid;
      rd_step_q <= rd_valid;
      rd_done_q <= rd_step_q;
    end
    wr_error_q <= write_fails(wr_addr, wr_data);
  end

  assign wr_done  = wr_done_q;
  assign wr_error = wr_error_q;
  assign rd_done  = rd_done_q;
  assign rd_error = read_fails(rd_addr);
  assign rd_data  = read_value(rd_addr);

  // clip counter model, an event counted one cycle after its beat

  logic [CountWidth-1:0] m_clip[NumInputs];
  logic [CountWidth-1:0] m_clip_copy[NumInputs];
  logic [CountWidth-1:0] m_clip_read;
  logic m_clip_copied;
  logic clip_prev_valid;
  beat_t clip_prev_index;
  logic [InputsPerBeat-1:0] clip_prev_bits;
  int clip_saturated_events;
  int clip_clears_on_event;
  int clip_clears_at_max;

  always @(posedge clk) begin
    logic event_in;
    if (!rst_n) begin
      foreach (m_clip[i]) m_clip[i] = '0;
      m_clip_read = '0;
      clip_prev_valid = 1'b0;
    end else begin
      m_clip_read = m_clip[clip_rd_index];
      if (clip_capture) begin
        m_clip_copy   = m_clip;
        m_clip_copied = 1'b1;
      end
      for (int i = 0; i < NumInputs; i++) begin
        event_in = clip_prev_valid && clip_prev_index == beat_t'(i / InputsPerBeat) &&
            clip_prev_bits[i%InputsPerBeat];
        if (clip_clear && clip_clear_index == SlotWidth'(i)) begin
          if (event_in) clip_clears_on_event++;
          if (m_clip[i] == CountMax) clip_clears_at_max++;
          m_clip[i] = CountWidth'(event_in);
        end else if (event_in) begin
          if (m_clip[i] == CountMax) clip_saturated_events++;
          else m_clip[i] = m_clip[i] + 1'b1;
        end
      end
      clip_prev_valid = clip_valid;
      clip_prev_index = clip_index;
      clip_prev_bits  = clip_bits;
    end
  end

  // The record holds counters 0x200 to 0x260 in pairs 0 to 12 and the blanking counters
  // (0x264 to 0x26C) in pairs 13 and 14, each group ending in a zero word.
  localparam int FirstBlankCounter = 25;
  localparam int RecordPairs = 15;

  function automatic logic [2*CountWidth-1:0] blank_pair(int pair,
                                                         logic [CountWidth-1:0] copy[NumCounters]);
    return pair == 13 ? {copy[26], copy[25]} : {32'd0, copy[27]};
  endfunction

  // event counter and interrupt model, every event registered once on arrival

  logic [CountWidth-1:0] m_count[NumCounters];
  logic [CountWidth-1:0] m_count_copy[NumCounters];
  logic m_count_copied;
  int unsigned prev_weight[NumCounters];
  logic [NumIrqs-1:0] prev_irq_events;
  logic [NumSlots-1:0] prev_stale_set;
  logic [NumIrqs-1:0] m_status;
  logic [NumIrqs-1:0] m_enable;
  logic [NumSlots-1:0] m_stale;
  logic m_irq;
  logic m_ring_error;
  int count_saturated_events;
  int count_clears_on_event;
  int blank_saturated_events[3];
  int blank_clears_on_event[3];
  int blank_record_pairs;
  int irq_clears_on_event;
  int stale_clears_on_event;

  function automatic void event_weights(output int unsigned weight[NumCounters],
                                        output logic [NumIrqs-1:0] irq_events);
    foreach (weight[i]) weight[i] = 0;
    weight[0] = int'(frame_err && frame_err_kind == FrameErrEarlySos);
    weight[1] = int'(frame_err && frame_err_kind == FrameErrMissingSos);
    weight[2] = int'(frame_err && frame_err_kind == FrameErrChannel);
    weight[3] = int'(acm_overrun);
    weight[4] = int'(drop);
    weight[5] = int'(aborted);
    weight[6] = int'(sent);
    weight[7] = int'(commit_applied);
    weight[8] = int'(commit_discarded);
    for (int k = 0; k < 5; k++) weight[9+k] = int'(outcome_valid && outcome == outcome_e'(k));
    weight[14] = int'(sat_count);
    weight[15] = int'(export_done);
    weight[16] = int'(export_skipped);
    weight[17] = int'(export_truncated);
    weight[18] = int'(write_error);
    weight[19] = int'(ring_error);
    weight[20] = int'(group_done);
    weight[21] = int'(solve_done);
    weight[22] = int'(stale);
    weight[23] = int'(stats_done);
    weight[24] = int'(stats_skipped);
    weight[25] = int'(blanked);
    weight[26] = int'(reseed);
    weight[27] = int'(outcome_valid && outcome == OutcomeBlanked);
    irq_events = {window_timeout, solve_done, frame_err, drop, stale, write_error, ring_error};
  endfunction

  always @(posedge clk) begin
    logic clear;
    longint unsigned sum;
    logic [NumIrqs-1:0] irq_clear;
    logic [NumSlots-1:0] stale_clear;
    if (!rst_n) begin
      foreach (m_count[i]) m_count[i] = '0;
      foreach (prev_weight[i]) prev_weight[i] = 0;
      prev_irq_events = '0;
      prev_stale_set = '0;
      m_status = '0;
      m_enable = '0;
      m_stale = '0;
      m_irq = 1'b0;
      m_ring_error = 1'b0;
    end else begin
      if (stats_capture) begin
        m_count_copy   = m_count;
        m_count_copied = 1'b1;
      end
      for (int i = 0; i < NumCounters; i++) begin
        clear = wen && ap_word == {GroupCounter, 5'(i)};
        if (clear && prev_weight[i] != 0) begin
          count_clears_on_event++;
          if (i >= FirstBlankCounter) blank_clears_on_event[i-FirstBlankCounter]++;
        end
        sum = (clear ? 64'd0 : 64'(m_count[i])) + 64'(prev_weight[i]);
        if (sum > 64'(CountMax)) begin
          count_saturated_events++;
          if (i >= FirstBlankCounter) blank_saturated_events[i-FirstBlankCounter]++;
          sum = 64'(CountMax);
        end
        m_count[i] = CountWidth'(sum);
      end
      m_irq = |(m_status & m_enable);
      irq_clear = (wen && ap_word == WordIrqStatus) ? ap_data[NumIrqs-1:0] : '0;
      stale_clear = (wen && ap_word == WordStaleSlots) ? ap_data : '0;
      if ((irq_clear & prev_irq_events) != '0) irq_clears_on_event++;
      if ((stale_clear & prev_stale_set) != '0) stale_clears_on_event++;
      m_status = (m_status & ~irq_clear) | prev_irq_events;
      m_stale  = (m_stale & ~stale_clear) | prev_stale_set;
      if (wen && ap_word == WordIrqEnable) m_enable = ap_data[NumIrqs-1:0];
      m_ring_error = ring_error;
      event_weights(prev_weight, prev_irq_events);
      prev_stale_set = stale ? NumSlots'(1) << stale_slot : '0;
    end
  end

  // host port model

  typedef struct {
    int cycle;
    logic [AxilAddrWidth-1:0] addr;
  } addr_beat_t;

  typedef struct {
    int cycle;
    logic [31:0] data;
    logic [3:0] strb;
  } data_beat_t;

  typedef struct {
    int due;
    logic [1:0] resp;
    logic [31:0] data;
  } response_t;

  addr_beat_t aw_q[$];
  data_beat_t w_q[$];
  addr_beat_t ar_q[$];
  response_t b_q[$];
  response_t r_q[$];
  int last_b_cycle;
  int writes_done;
  int reads_done;
  int writes_behind_response;
  int writes_issued_late;

  logic bvalid_seen;
  logic bready_seen;
  logic [1:0] bresp_seen;
  logic rvalid_seen;
  logic rready_seen;
  logic [1:0] rresp_seen;
  logic [31:0] rdata_seen;

  always @(negedge clk) begin
    int later;
    int issue;
    response_t response;
    if (!rst_n) begin
      if (awready || wready || arready || bvalid || rvalid) fail("host port active in reset");
      aw_q.delete();
      w_q.delete();
      ar_q.delete();
      b_q.delete();
      r_q.delete();
      last_b_cycle = -100;
      bvalid_seen  = 1'b0;
      rvalid_seen  = 1'b0;
    end else if (cycle > 2) begin
      // write command against the oldest address and data
      if (wr_valid) begin
        if (aw_q.size() == 0 || w_q.size() == 0) fail("write command without address and data");
        if (b_q.size() != 0) fail("write command while a response waits");
        if (wr_addr !== aw_q[0].addr || wr_data !== w_q[0].data || wr_strb !== w_q[0].strb) begin
          fail("write command carries the wrong address, data or strobe");
        end
        later = aw_q[0].cycle > w_q[0].cycle ? aw_q[0].cycle : w_q[0].cycle;
        issue = later + 1 > last_b_cycle + 1 ? later + 1 : last_b_cycle + 1;
        if (issue > later + 1) writes_issued_late++;
        if (cycle != issue + 1) begin
          fail($sformatf("write command in cycle %0d, expected %0d", cycle, issue + 1));
        end
        response.due  = cycle + 2;
        response.resp = write_fails(aw_q[0].addr, w_q[0].data) ? 2'b10 : 2'b00;
        response.data = '0;
        b_q.push_back(response);
        void'(aw_q.pop_front());
        void'(w_q.pop_front());
      end

      // ready while nothing is held
      if (awready !== (aw_q.size() == 0 || aw_q[0].cycle >= cycle)) fail("awready wrong");
      if (wready !== (w_q.size() == 0 || w_q[0].cycle >= cycle)) fail("wready wrong");
      if (arready !== (ar_q.size() == 0 && r_q.size() == 0)) fail("arready wrong");

      // write response
      if (bvalid_seen && !bready_seen && (!bvalid || bresp !== bresp_seen)) begin
        fail("write response changed before it was taken");
      end
      if (bvalid) begin
        if (b_q.size() == 0 || cycle < b_q[0].due) fail("write response too early");
        if (bresp !== b_q[0].resp) fail("write response code wrong");
        if (!bvalid_seen && cycle != b_q[0].due) fail("write response late");
        if (bready) begin
          void'(b_q.pop_front());
          last_b_cycle = cycle;
          writes_done++;
        end
      end else if (b_q.size() != 0 && cycle >= b_q[0].due) begin
        fail("write response missing");
      end

      // read command and response
      if (rd_valid) begin
        if (ar_q.size() == 0 || cycle != ar_q[0].cycle + 1)
          fail("read command not one cycle after its handshake");
        if (rd_addr !== ar_q[0].addr) fail("read command carries the wrong address");
        response.due  = cycle + 3;
        response.resp = read_fails(ar_q[0].addr) ? 2'b10 : 2'b00;
        response.data = read_fails(ar_q[0].addr) ? '0 : read_value(ar_q[0].addr);
        r_q.push_back(response);
        void'(ar_q.pop_front());
      end
      if (rvalid_seen && !rready_seen && (!rvalid || rresp !== rresp_seen || rdata !== rdata_seen)) begin
        fail("read response changed before it was taken");
      end
      if (rvalid) begin
        if (r_q.size() == 0 || cycle < r_q[0].due) fail("read response too early");
        if (rresp !== r_q[0].resp || rdata !== r_q[0].data) fail("read response wrong");
        if (!rvalid_seen && cycle != r_q[0].due) fail("read response late");
        if (rready) begin
          void'(r_q.pop_front());
          reads_done++;
        end
      end else if (r_q.size() != 0 && cycle >= r_q[0].due) begin
        fail("read response missing");
      end

      // handshakes of this cycle
      if (awvalid && awready) begin
        if (b_q.size() != 0) writes_behind_response++;
        aw_q.push_back('{cycle, awaddr});
      end
      if (wvalid && wready) w_q.push_back('{cycle, wdata, wstrb});
      if (arvalid && arready) ar_q.push_back('{cycle, araddr});

      bvalid_seen = bvalid;
      bready_seen = bready;
      bresp_seen  = bresp;
      rvalid_seen = rvalid;
      rready_seen = rready;
      rresp_seen  = rresp;
      rdata_seen  = rdata;
    end
  end

  // unit outputs against the models
  always @(negedge clk) begin
    if (rst_n && cycle > 2) begin
      foreach (m_clip[i]) begin
        if (u_clip.count_q[i] !== m_clip[i]) fail($sformatf("clip counter %0d wrong", i));
      end
      if (clip_rd_count !== m_clip_read) fail("clip counter read wrong");
      if (m_clip_copied && clip_stats !== {m_clip_copy[2*clip_pair+1], m_clip_copy[2*clip_pair]}) begin
        fail("clip counter record pair wrong");
      end
      foreach (m_count[i]) begin
        if (counter_value[i] !== m_count[i]) fail($sformatf("event counter %0d wrong", i));
      end
      if (m_count_copied && stats_pair < 13 &&
          stats_data !== {(stats_pair == 12 ? 32'd0 : m_count_copy[2*stats_pair+1]),
                          m_count_copy[2*stats_pair]}) begin
        fail("event counter record pair wrong");
      end
      if (m_count_copied && stats_pair >= 13 && int'(stats_pair) < RecordPairs) begin
        if (stats_data !== blank_pair(int'(stats_pair), m_count_copy)) begin
          fail($sformatf("blanking counter record pair %0d wrong", stats_pair));
        end
        if (stats_data != '0) blank_record_pairs++;
      end
      if (irq_status !== m_status) fail("irq status wrong");
      if (irq_enable !== m_enable) fail("irq enable wrong");
      if (stale_slots !== m_stale) fail("stale slots wrong");
      if (irq !== m_irq) fail("irq wrong");
      if (ring_error_q !== m_ring_error) fail("ring error flag wrong");
    end
  end

  // control unit with its memory windows

  logic                     window_arvalid;
  logic                     window_arready;
  logic [AxilAddrWidth-1:0] window_araddr;
  logic                     window_rvalid;
  logic                     window_rready;
  logic [AxilDataWidth-1:0] window_rdata;
  logic [              1:0] window_rresp;
  logic                     window_awvalid;
  logic                     window_awready;
  logic [AxilAddrWidth-1:0] window_awaddr;
  logic                     window_wvalid;
  logic                     window_wready;
  logic [AxilDataWidth-1:0] window_wdata;
  logic                     window_bvalid;
  logic [              1:0] window_bresp;
  logic                     window_irq;
  logic                     window_stats_capture;
  logic [BankSlotWidth-1:0] window_stats_bank_slot;
  logic [              1:0] window_stats_part;
  logic [ AxiDataWidth-1:0] window_result_data     [ResultBanks];

  qh_ingest_csr_if ingest_csr ();
  qh_bf_csr_if bf_csr ();
  qh_wstore_csr_if wstore_csr ();
  qh_sched_csr_if sched_csr ();
  qh_solver_csr_if solver_csr ();
  qh_dma_csr_if dma_csr ();
  qh_blank_csr_if blank_csr ();
  qh_hostrd_if #(.AddrWidth(WstoreHostAddrWidth)) wstore_rd ();
  qh_hostrd_if #(.AddrWidth(QstoreHostAddrWidth)) qstore_rd ();

  qh_regs_control u_control (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axil_awvalid (window_awvalid),
      .s_axil_awready (window_awready),
      .s_axil_awaddr  (window_awaddr),
      .s_axil_awprot  (3'd0),
      .s_axil_wvalid  (window_wvalid),
      .s_axil_wready  (window_wready),
      .s_axil_wdata   (window_wdata),
      .s_axil_wstrb   (4'hf),
      .s_axil_bvalid  (window_bvalid),
      .s_axil_bready  (1'b1),
      .s_axil_bresp   (window_bresp),
      .s_axil_arvalid (window_arvalid),
      .s_axil_arready (window_arready),
      .s_axil_araddr  (window_araddr),
      .s_axil_arprot  (3'd0),
      .s_axil_rvalid  (window_rvalid),
      .s_axil_rready  (window_rready),
      .s_axil_rdata   (window_rdata),
      .s_axil_rresp   (window_rresp),
      .irq            (window_irq),
      .ingest_csr     (ingest_csr),
      .bf_csr         (bf_csr),
      .wstore_csr     (wstore_csr),
      .sched_csr      (sched_csr),
      .solver_csr     (solver_csr),
      .dma_csr        (dma_csr),
      .blank_csr      (blank_csr),
      .wstore_rd      (wstore_rd),
      .qstore_rd      (qstore_rd),
      .slot_result    ('0),
      .stats_capture  (window_stats_capture),
      .stats_bank_slot(window_stats_bank_slot),
      .stats_part     (window_stats_part),
      .result_data    (window_result_data)
  );

  // the other units stay quiet
  initial begin
    ingest_csr.tbl_reject = 1'b0;
    ingest_csr.tbl_pending = 1'b0;
    ingest_csr.tbl_rd_map = 1'b0;
    ingest_csr.tbl_rd_slot = '0;
    ingest_csr.clip_rd_count = '0;
    ingest_csr.stats_clip_data = '0;
    ingest_csr.boundary = 1'b0;
    ingest_csr.frame_err = 1'b0;
    ingest_csr.frame_err_kind = FrameErrNone;
    ingest_csr.acm_overrun = 1'b0;
    {bf_csr.drop, bf_csr.sent, bf_csr.aborted} = '0;
    {wstore_csr.commit_applied, wstore_csr.commit_discarded, wstore_csr.group_done} = '0;
    sched_csr.outcome_valid = 1'b0;
    sched_csr.outcome_slot = '0;
    sched_csr.outcome = outcome_e'(0);
    sched_csr.stale = 1'b0;
    sched_csr.stale_slot = '0;
    sched_csr.solver_busy = 1'b0;
    sched_csr.status_word = '0;
    sched_csr.stats_status = '0;
    sched_csr.stats_spectrum = '0;
    solver_csr.solve_done = 1'b0;
    solver_csr.solve_slot = '0;
    solver_csr.solve_rank = '0;
    solver_csr.solve_iterations = '0;
    solver_csr.solve_kept = '0;
    solver_csr.solve_lambda = '0;
    solver_csr.solve_sigma = '0;
    solver_csr.sat_count = '0;
    dma_csr.ring_head = '0;
    dma_csr.ring_busy = 1'b0;
    dma_csr.ring_error = 1'b0;
    dma_csr.export_done = 1'b0;
    dma_csr.export_skipped = 1'b0;
    dma_csr.export_truncated = 1'b0;
    dma_csr.write_error = 1'b0;
    dma_csr.stats_busy = 1'b0;
    dma_csr.stats_rd_beat = '0;
    dma_csr.stats_done = 1'b0;
    dma_csr.stats_skipped = 1'b0;
    blank_csr.blanked = 1'b0;
    blank_csr.reseed = 1'b0;
    foreach (window_result_data[b]) window_result_data[b] = '0;
  end

  // read targets
  typedef enum int {
    TargetRegs,
    TargetWstore,
    TargetQstore
  } target_e;

  localparam int Wstore = 0;
  localparam int Qstore = 1;

  // an answer that would arrive this many cycles after the handshake is already too late
  localparam int LimitOffset = WindowWaitLimit + 5;

  // memory models: an answer 3 + delay cycles after its request, as with no other user
  int          memory_due        [2];
  int          memory_late_cycle [2];
  int          memory_last_answer[2];
  int          memory_next_delay [2];
  int          memory_serial     [2];
  logic [16:0] memory_asked      [2];
  logic [31:0] memory_word       [2];
  logic        memory_late       [2];
  logic        memory_rvalid     [2];
  logic [31:0] memory_rdata      [2];

  assign wstore_rd.rvalid = memory_rvalid[Wstore];
  assign wstore_rd.rdata  = memory_rdata[Wstore];
  assign qstore_rd.rvalid = memory_rvalid[Qstore];
  assign qstore_rd.rdata  = memory_rdata[Qstore];

  function automatic target_e target_of(logic [AxilAddrWidth-1:0] addr);
    if (addr >= 20'h40000 && addr < 20'h90500) return TargetWstore;
    if (addr >= 20'ha0000 && addr < 20'ha4000) return TargetQstore;
    return TargetRegs;
  endfunction

  function automatic logic [16:0] memory_addr_of(logic [AxilAddrWidth-1:0] addr);
    if (target_of(addr) == TargetWstore) return 17'((addr - 20'h40000) >> 2);
    return 17'(addr[13:2]);
  endfunction

  localparam logic [AxilAddrWidth-1:0] IrqStatusAddr = 20'h00020;
  localparam logic [AxilAddrWidth-1:0] IrqEnableAddr = 20'h00024;
  localparam logic [NumIrqs-1:0] TimeoutBit = NumIrqs'(1) << IrqWindowTimeout;

  // blanking registers and counters, and the statistics period
  localparam logic [AxilAddrWidth-1:0] BlankAddrs[4] = '{
      20'h00060,
      20'h00064,
      20'h00068,
      20'h0006c
  };
  localparam logic [31:0] BlankResets[4] = '{32'h010a_8000, 32'd8, 32'd0, 32'h0000_7fff};
  localparam logic [31:0] BlankMasks[4] = '{
      32'h0f0f_ff01,
      32'h0000_00ff,
      32'h001f_ffff,
      32'h0000_7fff
  };
  localparam logic [AxilAddrWidth-1:0] BlankCountAddrs[3] = '{20'h00264, 20'h00268, 20'h0026c};
  localparam logic [AxilAddrWidth-1:0] StatsPeriodAddr = 20'h00448;
  localparam string BlankNames[4] = '{"BLANK_CONTROL", "BLANK_RUN", "BLANK_FLOOR", "BLANK_LIMIT"};

  localparam logic [AxilAddrWidth-1:0] RegisterAddrs[17] = '{
      20'h00000,
      20'h00004,
      20'h00008,
      20'h00010,
      IrqStatusAddr,
      IrqEnableAddr,
      20'h00200,
      20'h00204,
      20'h00ffc,
      20'h01000,
      BlankAddrs[0],
      BlankAddrs[1],
      BlankAddrs[2],
      BlankAddrs[3],
      BlankCountAddrs[0],
      BlankCountAddrs[1],
      BlankCountAddrs[2]
  };

  // interrupt model of the control unit, as seen by a read in the next cycle
  logic [     NumIrqs-1:0] control_status;
  logic [     NumIrqs-1:0] control_enable;
  logic                    control_irq;

  // blanking model of the control unit, as seen by a read in the next cycle
  logic [            31:0] control_blank                 [4];
  logic [  CountWidth-1:0] control_counts                [3];
  logic [             2:0] control_pulses_q;
  logic                    control_stats_on;
  logic [  CountWidth-1:0] control_copy                  [3];
  logic                    control_copy_valid;
  logic                    control_beat_valid            [2];
  int                      control_beat_q;
  logic [AxiDataWidth-1:0] control_beat_expected;
  int                      control_beat_expected_at;
  int                      control_blank_writes          [4];
  int                      control_blank_clears_on_event;
  int                      control_captures;
  int                      control_blank_beats;

  // the record as read here, where every other source is held at zero
  function automatic logic [AxiDataWidth-1:0] record_beat_value(int beat);
    if (beat == 0) return 64'h0000_0000_0002_0000;
    if (beat == 158) return {control_copy[1], control_copy[0]};
    if (beat == 159) return {32'd0, control_copy[2]};
    return '0;
  endfunction

  // one cycle of the blanking model, at the falling edge after the interrupt model
  task automatic control_blank_step();
    logic [CountWidth:0] sum;
    logic clear;
    logic capture;

    // live settings and counters against the model
    if (blank_csr.cfg.enable !== control_blank[0][0] ||
        blank_csr.cfg.threshold !== control_blank[0][15:8] ||
        blank_csr.cfg.shift !== control_blank[0][19:16] ||
        blank_csr.cfg.hold !== control_blank[0][27:24] ||
        blank_csr.cfg.run_limit !== control_blank[1][7:0] ||
        blank_csr.cfg.floor !== control_blank[2][20:0]) begin
      fail("blanking settings differ from BLANK_CONTROL, BLANK_RUN or BLANK_FLOOR");
    end
    if (sched_csr.blank_limit !== control_blank[3][14:0])
      fail("schedule limit differs from BLANK_LIMIT");
    for (int i = 0; i < 3; i++) begin
      if (u_control.counter_value[FirstBlankCounter+i] !== control_counts[i]) begin
        fail($sformatf("blanking counter at %h wrong", BlankCountAddrs[i]));
      end
    end

    // record beats two cycles after their read
    if (control_beat_valid[1]) begin
      if (dma_csr.stats_rd_data !== control_beat_expected) begin
        fail($sformatf(
             "record beat %0d read %h, expected %h",
             control_beat_expected_at,
             dma_csr.stats_rd_data,
             control_beat_expected
             ));
      end
      if ((control_beat_expected_at == 158 || control_beat_expected_at == 159) &&
          control_beat_expected != '0) begin
        control_blank_beats++;
      end
    end
    control_beat_valid[1] = control_beat_valid[0] && control_copy_valid;
    control_beat_expected = record_beat_value(control_beat_q);
    control_beat_expected_at = control_beat_q;
    control_beat_valid[0] = 1'b1;
    control_beat_q = int'(dma_csr.stats_rd_beat);

    // capture at every boundary once STATS_PERIOD is 1
    capture = control_stats_on && ingest_csr.boundary;
    if (u_control.stats_capture !== capture) fail("statistics capture not at the boundary");
    if (capture) begin
      control_copy = control_counts;
      control_copy_valid = 1'b1;
      control_captures++;
    end

    // counters: a pulse reaches its counter a cycle later, and a clear keeps what reaches it
    for (int i = 0; i < 3; i++) begin
      clear = cycle == control_write_effect && control_write_addr == BlankCountAddrs[i];
      if (clear && control_pulses_q[i]) control_blank_clears_on_event++;
      sum = (clear ? '0 : {1'b0, control_counts[i]}) + (CountWidth + 1)'(control_pulses_q[i]);
      control_counts[i] = sum[CountWidth] ? CountMax : sum[CountWidth-1:0];
    end
    control_pulses_q = {
      sched_csr.outcome_valid && sched_csr.outcome == OutcomeBlanked,
      blank_csr.reseed,
      blank_csr.blanked
    };

    // register writes, unlisted bits dropped
    for (int r = 0; r < 4; r++) begin
      if (cycle == control_write_effect && control_write_addr == BlankAddrs[r]) begin
        control_blank[r] = control_write_data & BlankMasks[r];
        control_blank_writes[r]++;
      end
    end
  endtask

  // only the interrupt and blanking registers are written here, so the others keep their reset values
  function automatic logic [31:0] register_value(logic [AxilAddrWidth-1:0] addr,
                                                 output logic error);
    error = 1'b0;
    for (int r = 0; r < 4; r++) begin
      if (addr == BlankAddrs[r]) return control_blank[r];
    end
    for (int i = 0; i < 3; i++) begin
      if (addr == BlankCountAddrs[i]) return control_counts[i];
    end
    case (addr)
      20'h00000: return IdValue;
      20'h00004: return VersionValue;
      20'h00010: return 32'(NintReset);
      IrqStatusAddr: return 32'(control_status);
      IrqEnableAddr: return 32'(control_enable);
      20'h00008, 20'h00200, 20'h00204: return '0;
      default: begin
        error = 1'b1;
        return '0;
      end
    endcase
  endfunction

  always @(posedge clk) begin
    #1;
    for (int m = 0; m < 2; m++) begin
      memory_rvalid[m] = rst_n && memory_due[m] == cycle;
      if (memory_rvalid[m]) memory_rdata[m] = memory_word[m];
    end
  end

  // window read monitor against the memory map and the wait limit

  logic                        read_open;
  int                          read_handshake;
  target_e                     read_target;
  logic    [AxilAddrWidth-1:0] read_addr;
  logic                        read_forwarded;
  logic                        read_expected;
  logic                        read_answered;
  int                          read_due;
  logic    [              1:0] read_resp;
  logic    [             31:0] read_data;
  logic                        window_rvalid_held;
  logic    [              1:0] window_rresp_seen;
  logic    [             31:0] window_rdata_seen;

  int                          window_timeouts;
  int                          window_late_answers;
  int                          window_held_forwarded;
  int                          window_held_timed_out;
  int                          window_late_at_handshake;
  int                          window_late_at_accept;
  int                          window_limit_dropped;
  int                          window_last_in_time;
  int                          window_reads;

  int                          control_write_effect;
  int                          control_write_due;
  logic    [AxilAddrWidth-1:0] control_write_addr;
  logic    [             31:0] control_write_data;
  int                          control_writes;
  int                          control_flags_set;
  int                          control_clears_on_timeout;
  int                          control_irq_rises;

  function automatic int memory_of(target_e target);
    return target == TargetQstore ? Qstore : Wstore;
  endfunction

  always @(negedge clk) begin
    int m;
    logic error;
    logic [16:0] addr;
    logic timeout_answer;
    logic [NumIrqs-1:0] irq_clear;
    if (!rst_n) begin
      if (window_arready || window_rvalid || wstore_rd.req || qstore_rd.req) begin
        fail("control host port active in reset");
      end
      for (int k = 0; k < 2; k++) begin
        memory_due[k] = -1;
        memory_last_answer[k] = -100;
        memory_late_cycle[k] = -100;
        memory_late[k] = 1'b0;
      end
      read_open = 1'b0;
      window_rvalid_held = 1'b0;
      control_status = '0;
      control_enable = '0;
      control_irq = 1'b0;
      control_write_effect = -1;
      control_write_due = -1;
      control_blank = BlankResets;
      control_counts = '{default: '0};
      control_pulses_q = '0;
      control_stats_on = 1'b0;
      control_copy_valid = 1'b0;
      control_beat_valid = '{1'b0, 1'b0};
    end else if (cycle > 2) begin
      timeout_answer = 1'b0;
      for (int k = 0; k < 2; k++) begin
        // requests
        if (k == Wstore ? wstore_rd.req : qstore_rd.req) begin
          addr = k == Wstore ? wstore_rd.addr : 17'(qstore_rd.addr);
          if (memory_due[k] != -1) fail("memory request while an answer is owed");
          if (!read_open || read_answered || memory_of(
                  read_target
              ) != k || read_target == TargetRegs || read_forwarded) begin
            fail("memory request without a read of its window");
          end
          if (cycle != (memory_last_answer[k] > read_handshake ?
                            memory_last_answer[k] + 2 : read_handshake + 2)) begin
            fail($sformatf(
                 "memory request in cycle %0d, handshake in %0d, last answer in %0d",
                 cycle,
                 read_handshake,
                 memory_last_answer[k]
                 ));
          end
          if (addr !== memory_addr_of(read_addr)) fail("memory request carries the wrong address");
          if (memory_last_answer[k] > read_handshake) window_held_forwarded++;
          memory_serial[k]++;
          memory_asked[k] = addr;
          memory_word[k]  = {8'(memory_serial[k]), 7'(k + 1), addr};
          memory_due[k]   = cycle + 3 + memory_next_delay[k];
          read_forwarded  = 1'b1;
        end else if (read_open && !read_forwarded && !read_expected && memory_of(
                read_target
            ) == k && read_target != TargetRegs && memory_due[k] == -1 &&
                cycle <= read_handshake + LimitOffset && cycle >= read_handshake + 2 &&
                cycle >= memory_last_answer[k] + 2) begin
          fail("memory request missing");
        end

        // answers, the read's own or a late one
        if (memory_rvalid[k]) begin
          addr = k == Wstore ? wstore_rd.addr : 17'(qstore_rd.addr);
          if (addr !== memory_asked[k]) fail("memory address not held until the answer");
          memory_due[k] = -1;
          memory_last_answer[k] = cycle;
          if (memory_late[k]) begin
            window_late_answers++;
            memory_late_cycle[k] = cycle;
            if (read_open && memory_of(
                    read_target
                ) == k && read_target != TargetRegs && cycle == read_handshake + 1) begin
              window_late_at_accept++;
            end
            memory_late[k] = 1'b0;
          end else if (!read_open || read_expected || read_target == TargetRegs || memory_of(
                  read_target
              ) != k) begin
            fail("memory answer without its read");
          end else if (cycle < read_handshake + LimitOffset) begin
            read_expected = 1'b1;
            read_due = cycle + 1;
            read_resp = 2'b00;
            read_data = memory_word[k];
            if (cycle == read_handshake + LimitOffset - 1) window_last_in_time++;
          end else begin
            window_limit_dropped++;
          end
        end
      end

      // the wait limit
      if (read_open && !read_expected && read_target != TargetRegs &&
          cycle == read_handshake + LimitOffset) begin
        m = memory_of(read_target);
        read_expected = 1'b1;
        read_due = cycle + 1;
        read_resp = 2'b10;
        read_data = '0;
        window_timeouts++;
        if (!read_forwarded) window_held_timed_out++;
        if (memory_due[m] != -1) memory_late[m] = 1'b1;
      end

      // host response
      if (window_rvalid_held && (!window_rvalid || window_rresp !== window_rresp_seen ||
                                 window_rdata !== window_rdata_seen)) begin
        fail("control read response changed before it was taken");
      end
      if (window_rvalid && !window_rvalid_held) begin
        if (!read_open || read_answered) fail("control read response without a read");
        if (!read_expected || cycle != read_due) begin
          fail($sformatf(
               "control read response in cycle %0d, handshake in %0d, due in %0d",
               cycle,
               read_handshake,
               read_expected ? read_due : -1
               ));
        end
        if (window_rresp !== read_resp || window_rdata !== read_data) begin
          fail($sformatf(
               "control read of %h returned %h response %0d, expected %h response %0d",
               read_addr,
               window_rdata,
               window_rresp,
               read_data,
               read_resp
               ));
        end
        read_answered  = 1'b1;
        timeout_answer = read_target != TargetRegs && read_resp == 2'b10;
      end else if (read_open && read_expected && !read_answered && cycle >= read_due) begin
        fail("control read response missing");
      end
      if (window_rvalid && window_rready) begin
        read_open = 1'b0;
        window_reads++;
      end
      window_rvalid_held = window_rvalid && !window_rready;
      window_rresp_seen  = window_rresp;
      window_rdata_seen  = window_rdata;

      // interrupt registers: writes land three cycles after their handshake and answer a cycle later
      if (u_control.irq_status !== control_status) fail("control IRQ_STATUS wrong");
      if (window_irq !== control_irq) fail("control irq wrong");
      if (window_bvalid) begin
        if (cycle != control_write_due || window_bresp !== 2'b00) begin
          fail("control write response wrong");
        end
        control_write_due = -1;
        control_writes++;
      end else if (control_write_due != -1 && cycle >= control_write_due) begin
        fail("control write response missing");
      end
      irq_clear = '0;
      if (cycle == control_write_effect && control_write_addr == IrqStatusAddr) begin
        irq_clear = control_write_data[NumIrqs-1:0];
      end
      if (timeout_answer) begin
        control_flags_set++;
        if ((irq_clear & TimeoutBit) != '0) control_clears_on_timeout++;
      end
      if (!control_irq && |(control_status & control_enable)) control_irq_rises++;
      control_irq = |(control_status & control_enable);
      control_status = (control_status & ~irq_clear) | (timeout_answer ? TimeoutBit : '0);
      if (cycle == control_write_effect && control_write_addr == IrqEnableAddr) begin
        control_enable = control_write_data[NumIrqs-1:0];
      end
      control_blank_step();
      if ((window_awvalid && window_awready) || (window_wvalid && window_wready)) begin
        if (!(window_awvalid && window_awready && window_wvalid && window_wready)) begin
          fail("control write halves accepted apart");
        end
        if (control_write_due != -1) fail("control write accepted while one is open");
        control_write_effect = cycle + 3;
        control_write_due = cycle + 4;
        control_write_addr = window_awaddr;
        control_write_data = window_wdata;
      end

      // handshake
      if (window_arvalid && window_arready) begin
        if (read_open) fail("control read accepted while one is open");
        read_open = 1'b1;
        read_handshake = cycle;
        read_addr = window_araddr;
        read_target = target_of(window_araddr);
        read_forwarded = 1'b0;
        read_answered = 1'b0;
        read_expected = read_target == TargetRegs;
        read_due = cycle + 4;
        read_data = register_value(window_araddr, error);
        read_resp = error ? 2'b10 : 2'b00;
        if (read_target != TargetRegs && memory_late_cycle[memory_of(read_target)] == cycle) begin
          window_late_at_handshake++;
        end
      end
    end
  end

  // window read driver, from just after the rising edge

  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  task automatic window_read(input logic [AxilAddrWidth-1:0] addr, input int delay,
                             input int ready_wait, output int latency, output logic [1:0] resp,
                             output logic [31:0] data);
    int   handshake;
    logic taken;
    if (target_of(addr) != TargetRegs) memory_next_delay[memory_of(target_of(addr))] = delay;
    window_arvalid = 1'b1;
    window_araddr  = addr;
    do begin
      taken = window_arready;
      handshake = cycle;
      next_cycle();
    end while (!taken);
    window_arvalid = 1'b0;
    while (!window_rvalid) next_cycle();
    latency = cycle - handshake;
    resp = window_rresp;
    data = window_rdata;
    repeat (ready_wait) next_cycle();
    window_rready = 1'b1;
    next_cycle();
    window_rready = 1'b0;
  endtask

  task automatic expect_read(input logic [AxilAddrWidth-1:0] addr, input int delay,
                             input int latency, input logic [1:0] resp, string what);
    int seen_latency;
    logic [1:0] seen_resp;
    logic [31:0] seen_data;
    window_read(addr, delay, 0, seen_latency, seen_resp, seen_data);
    if (seen_latency != latency || seen_resp !== resp) begin
      fail($sformatf(
           "%s: latency %0d response %0d, expected %0d and %0d",
           what,
           seen_latency,
           seen_resp,
           latency,
           resp
           ));
    end
  endtask

  task automatic wait_until(int target);
    while (cycle < target) next_cycle();
  endtask

  function automatic logic [AxilAddrWidth-1:0] random_window_addr(target_e target);
    if (target == TargetWstore) return 20'h40000 + 20'(4 * $urandom_range(20'h50500 / 4 - 1));
    return 20'ha0000 + 20'(4 * $urandom_range(20'h4000 / 4 - 1));
  endfunction

  function automatic int random_delay();
    int pick;
    pick = $urandom_range(9);
    if (pick < 4) return $urandom_range(3);
    if (pick < 6) return $urandom_range(40);
    if (pick < 8) return $urandom_range(WindowWaitLimit - 6, WindowWaitLimit + 6);
    return $urandom_range(WindowWaitLimit + 80, WindowWaitLimit + 200);
  endfunction

  task automatic random_reads(int stop);
    int pick;
    int latency;
    logic [1:0] resp;
    logic [31:0] data;
    logic [AxilAddrWidth-1:0] addr;
    while (cycle < stop) begin
      pick = $urandom_range(9);
      if (pick < 4) addr = random_window_addr(TargetWstore);
      else if (pick < 7) addr = random_window_addr(TargetQstore);
      else if (pick < 8) addr = 20'h90500 + 20'(4 * $urandom_range(20'hfb00 / 4 - 1));
      else addr = RegisterAddrs[$urandom_range($size(RegisterAddrs)-1)];
      window_read(addr, random_delay(), $urandom_range(3) == 0 ? $urandom_range(4) : 0, latency,
                  resp, data);
      repeat ($urandom_range(3)) next_cycle();
    end
  endtask

  // interrupt register writes on the control port, one at a time
  task automatic control_write(input logic [AxilAddrWidth-1:0] addr, input logic [31:0] data);
    logic taken;
    window_awvalid = 1'b1;
    window_wvalid  = 1'b1;
    window_awaddr  = addr;
    window_wdata   = data;
    do begin
      taken = window_awready && window_wready;
      next_cycle();
    end while (!taken);
    window_awvalid = 1'b0;
    window_wvalid  = 1'b0;
    while (!window_bvalid) next_cycle();
    next_cycle();
  endtask

  task automatic expect_register(input logic [AxilAddrWidth-1:0] addr, input logic [31:0] value,
                                 string what);
    int latency;
    logic [1:0] resp;
    logic [31:0] data;
    window_read(addr, 0, 0, latency, resp, data);
    if (resp !== 2'b00 || data !== value) begin
      fail($sformatf("%s: read %h response %0d, expected %h", what, data, resp, value));
    end
  endtask

  task automatic wait_for_late_answers();
    for (int k = 0; k < 2; k++) begin
      if (memory_due[k] != -1) wait_until(memory_due[k] + 1);
    end
  endtask

  // a timed-out read with a write of one to WINDOW_TIMEOUT landing offset cycles after its answer
  task automatic timeout_with_clear(input int offset);
    int start;
    int latency;
    logic [1:0] resp;
    logic [31:0] data;
    start = cycle;
    fork
      window_read(20'h40500, 600, 0, latency, resp, data);
      begin
        while (!read_open || read_handshake < start) next_cycle();
        wait_until(read_handshake + LimitOffset + 1 + offset - 3);
        control_write(IrqStatusAddr, 32'(TimeoutBit));
      end
    join
    if (resp !== 2'b10 || latency != WindowWaitLimit + 6) fail("read meant to time out did not");
  endtask

  task automatic random_control_writes(int stop);
    while (cycle < stop - 400) begin
      repeat ($urandom_range(300)) next_cycle();
      if ($urandom_range(3) == 0) control_write(IrqEnableAddr, $urandom);
      else control_write(IrqStatusAddr, $urandom_range(1) == 0 ? 32'(TimeoutBit) : $urandom);
      if ($urandom_range(1) == 0) random_blank_write();
    end
  endtask

  // a blanking register or counter, often with every bit set or clear
  task automatic random_blank_write();
    int pick;
    logic [31:0] data;
    pick = $urandom_range(6);
    data = $urandom;
    if ($urandom_range(3) == 0) data = $urandom_range(1) == 0 ? '1 : '0;
    if (pick < 4) control_write(BlankAddrs[pick], data);
    else control_write(BlankCountAddrs[pick-4], data);
  endtask

  task automatic check_blank_reset(string when);
    string what;
    for (int r = 0; r < 4; r++) begin
      what = {BlankNames[r], when};
      expect_register(BlankAddrs[r], BlankResets[r], what);
    end
    for (int i = 0; i < 3; i++) begin
      what = $sformatf("counter at %h%s", BlankCountAddrs[i], when);
      expect_register(BlankCountAddrs[i], 0, what);
    end
  endtask

  // each register with every bit set, every bit clear and a random value
  task automatic blank_register_writes();
    logic [31:0] value;
    string what;
    for (int r = 0; r < 4; r++) begin
      for (int k = 0; k < 3; k++) begin
        value = k == 0 ? '1 : k == 1 ? '0 : $urandom;
        what  = $sformatf("%s after a write of %h", BlankNames[r], value);
        control_write(BlankAddrs[r], value);
        expect_register(BlankAddrs[r], value & BlankMasks[r], what);
      end
    end
  endtask

  function automatic stats_beat_t random_record_beat();
    if ($urandom_range(2) != 0) return stats_beat_t'($urandom_range(157, 160));
    return stats_beat_t'($urandom_range(160));
  endfunction

  // a record at every boundary from here on
  task automatic start_records();
    control_write(StatsPeriodAddr, 1);
    control_stats_on = 1'b1;
  endtask

  // blanking pulses, blanked outcomes, boundaries and record beat reads on the control unit
  task automatic drive_control_events(int stop);
    while (cycle < stop) begin
      blank_csr.blanked = $urandom_range(2) == 0;
      blank_csr.reseed = $urandom_range(5) == 0;
      sched_csr.outcome_valid = $urandom_range(7) == 0;
      sched_csr.outcome = OutcomeBlanked;
      ingest_csr.boundary = $urandom_range(40) == 0;
      dma_csr.stats_rd_beat = random_record_beat();
      next_cycle();
    end
    blank_csr.blanked = 1'b0;
    blank_csr.reseed = 1'b0;
    sched_csr.outcome_valid = 1'b0;
    ingest_csr.boundary = 1'b0;
  endtask

  logic window_done;

  initial begin
    int latency;
    int late;
    logic [1:0] resp;
    logic [31:0] data;
    string what;
    window_done = 1'b0;
    window_arvalid = 1'b0;
    window_araddr = '0;
    window_rready = 1'b0;
    window_awvalid = 1'b0;
    window_awaddr = '0;
    window_wvalid = 1'b0;
    window_wdata = '0;
    memory_next_delay = '{0, 0};
    memory_serial = '{0, 0};
    wait (rst_n);
    wait_until(20);

    // blanking registers: reset values, field masks and unlisted bits
    check_blank_reset(" after reset");
    blank_register_writes();

    // a read the memory answers after 600 cycles: SLVERR at the limit
    expect_read(20'h40010, 600, WindowWaitLimit + 6, 2'b10, "read unanswered for 600 cycles");
    late = memory_due[Wstore];

    // registers and the other memory are not held by the late answer
    expect_read(20'h00000, 0, 4, 2'b00, "register read behind a timeout");
    expect_read(20'ha0040, 0, 6, 2'b00, "warm-start Q read behind a late answer");
    if (memory_due[Wstore] != late) fail("late answer arrived too early for the test");

    // the next read of the same memory waits for the late answer, then gets its own data
    expect_read(20'h80100, 0, late + 6 - cycle, 2'b00, "read held by a late answer");
    if (window_late_answers != 1 || window_held_forwarded != 1) fail("held read not seen");

    // the edges of the limit
    expect_read(20'h40020, WindowWaitLimit - 1, WindowWaitLimit + 5, 2'b00, "wait of 511");
    expect_read(20'h40024, WindowWaitLimit, WindowWaitLimit + 6, 2'b10, "wait of 512");
    expect_read(20'h40028, 0, 6, 2'b00, "read after an answer at the limit");
    expect_read(20'ha0100, 700, WindowWaitLimit + 6, 2'b10, "warm-start Q unanswered");
    expect_read(20'h90000, 0, 6, 2'b00, "shift table read behind a warm-start Q timeout");
    expect_read(20'ha0104, 0, memory_due[Qstore] + 6 - cycle, 2'b00,
                "warm-start Q read held by a late answer");

    // a late answer meeting a new read, from two cycles before its handshake to two after
    for (int offset = -2; offset <= 2; offset++) begin
      expect_read(20'h40100, 600, WindowWaitLimit + 6, 2'b10, "read unanswered for 600 cycles");
      late = memory_due[Wstore];
      wait_until(late - offset);
      window_read(20'h40200 + 20'(4 * (offset + 2)), 0, 0, latency, resp, data);
      if (resp !== 2'b00 || latency != (offset <= 0 ? 6 : offset + 6)) begin
        fail($sformatf("late answer %0d cycles after a handshake: latency %0d", offset, latency));
      end
    end

    // a held read that times out before the late answer arrives
    expect_read(20'h40300, 1500, WindowWaitLimit + 6, 2'b10, "read unanswered for 1500 cycles");
    expect_read(20'h40304, 0, WindowWaitLimit + 6, 2'b10, "held read past the limit");
    wait_until(memory_due[Wstore] + 1);
    expect_read(20'h40308, 0, 6, 2'b00, "read after the late answer");
    if (window_held_timed_out != 1) fail("held read timeout not seen");

    // WINDOW_TIMEOUT: left set by the timeouts above, cleared by a write of one alone
    expect_register(IrqStatusAddr, 32'(TimeoutBit), "IRQ_STATUS after the timeouts");
    control_write(IrqStatusAddr, 32'(~TimeoutBit));
    expect_register(IrqStatusAddr, 32'(TimeoutBit), "IRQ_STATUS after a write of the other bits");
    control_write(IrqStatusAddr, 32'(TimeoutBit));
    expect_register(IrqStatusAddr, 0, "IRQ_STATUS after a write of one");

    // no flag from an answered window read or from an unmapped address
    control_write(IrqEnableAddr, 32'(TimeoutBit));
    expect_register(IrqEnableAddr, 32'(TimeoutBit), "IRQ_ENABLE");
    expect_read(20'h40600, 0, 6, 2'b00, "weight read with the flag enabled");
    expect_read(20'ha0200, 40, 46, 2'b00, "warm-start Q read with the flag enabled");
    expect_read(20'h90500, 0, 4, 2'b10, "read of the unmapped window gap");
    expect_read(20'h00ffc, 0, 4, 2'b10, "read of an unused register word");
    expect_read(20'hff000, 0, 4, 2'b10, "read outside the map");
    expect_register(IrqStatusAddr, 0, "IRQ_STATUS after answered and unmapped reads");
    if (window_irq) fail("irq high with no status bit set");

    // a timeout sets it for the next read, and irq follows
    expect_read(20'h40604, 600, WindowWaitLimit + 6, 2'b10, "timeout with the flag enabled");
    expect_register(IrqStatusAddr, 32'(TimeoutBit), "IRQ_STATUS read right after a timeout");
    if (!window_irq) fail("irq low with WINDOW_TIMEOUT set and enabled");

    // a clear landing a cycle before, in and a cycle after the cycle of the timed-out answer
    for (int offset = -1; offset <= 1; offset++) begin
      wait_for_late_answers();
      timeout_with_clear(offset);
      what = $sformatf("IRQ_STATUS after a clear %0d cycles from a timeout", offset);
      expect_register(IrqStatusAddr, offset <= 0 ? 32'(TimeoutBit) : 0, what);
      if (window_irq !== (offset <= 0)) fail("irq does not follow WINDOW_TIMEOUT");
    end
    if (control_clears_on_timeout != 1) fail("clear in the cycle of a timeout not seen");

    // masked, then enabled and cleared
    control_write(IrqEnableAddr, 0);
    wait_for_late_answers();
    expect_read(20'ha0204, 700, WindowWaitLimit + 6, 2'b10, "warm-start Q timeout, masked");
    expect_register(IrqStatusAddr, 32'(TimeoutBit), "IRQ_STATUS after a masked timeout");
    if (window_irq) fail("irq high from a masked WINDOW_TIMEOUT");
    control_write(IrqEnableAddr, 32'(TimeoutBit));
    if (!window_irq) fail("irq low after WINDOW_TIMEOUT was enabled");
    control_write(IrqStatusAddr, 32'(TimeoutBit));
    if (window_irq) fail("irq high after WINDOW_TIMEOUT was cleared");
    control_write(IrqEnableAddr, 0);
    wait_for_late_answers();

    // random reads beside random interrupt register writes, then a late answer owed across the reset
    start_records();
    fork
      random_reads(15000);
      random_control_writes(15000);
      drive_control_events(15000);
    join
    wait_until(17000);
    expect_read(20'h40400, 100000, WindowWaitLimit + 6, 2'b10, "read owed across reset");
    wait (!rst_n);
    wait (rst_n);
    next_cycle();
    expect_read(20'h40404, 0, 6, 2'b00, "first read after reset");
    expect_register(IrqStatusAddr, 0, "IRQ_STATUS after reset");
    check_blank_reset(" after the second reset");
    start_records();
    fork
      random_reads(Cycles - 1000);
      random_control_writes(Cycles - 1000);
      drive_control_events(Cycles - 1000);
    join

    $display(
        "window reads %0d: timeouts %0d (%0d held), late answers %0d (%0d at a handshake, %0d at an accept), held and forwarded %0d, answers at the limit %0d, last in time %0d",
        window_reads, window_timeouts, window_held_timed_out, window_late_answers,
        window_late_at_handshake, window_late_at_accept, window_held_forwarded,
        window_limit_dropped, window_last_in_time);
    $display("interrupt writes %0d, WINDOW_TIMEOUT sets %0d (%0d on a clear), irq rises %0d",
             control_writes, control_flags_set, control_clears_on_timeout, control_irq_rises);
    if (control_writes < 40 || control_irq_rises < 10) begin
      fail("interrupt register coverage incomplete");
    end
    if (window_late_answers < 20 || window_held_forwarded < 10 || window_limit_dropped == 0 ||
        window_last_in_time == 0 || window_late_at_handshake == 0 || window_late_at_accept == 0) begin
      fail("window read coverage incomplete");
    end
    $display(
        "blanking writes %0d %0d %0d %0d, counter clears on an event %0d, captures %0d, nonzero blanking beats %0d",
        control_blank_writes[0], control_blank_writes[1], control_blank_writes[2],
        control_blank_writes[3], control_blank_clears_on_event, control_captures,
        control_blank_beats);
    foreach (control_blank_writes[r]) begin
      if (control_blank_writes[r] < 5) fail("blanking register coverage incomplete");
    end
    if (control_blank_clears_on_event == 0 || control_captures < 100 || control_blank_beats < 100) begin
      fail("blanking counter coverage incomplete");
    end
    window_done = 1'b1;
  end

  // stimulus, driven just after the rising edge

  int sat_preloads;

  task automatic preload();
    // counters a few events short of saturation
    sat_preloads++;
    for (int i = 0; i < NumInputs; i += 5) begin
      u_clip.count_q[i] = CountMax - CountWidth'($urandom_range(3));
      m_clip[i] = u_clip.count_q[i];
    end
    u_events.g_counter[0].u_counter.count = CountMax - CountWidth'($urandom_range(3));
    m_count[0] = u_events.g_counter[0].u_counter.count;
    u_events.g_counter[14].u_counter.count = CountMax - CountWidth'($urandom_range(40));
    m_count[14] = u_events.g_counter[14].u_counter.count;
    u_events.g_counter[19].u_counter.count = CountMax - CountWidth'($urandom_range(3));
    m_count[19] = u_events.g_counter[19].u_counter.count;
    u_events.g_counter[24].u_counter.count = CountMax;
    m_count[24] = CountMax;
    u_events.g_counter[25].u_counter.count = CountMax - CountWidth'($urandom_range(4));
    m_count[25] = u_events.g_counter[25].u_counter.count;
    u_events.g_counter[26].u_counter.count = CountMax - CountWidth'($urandom_range(4));
    m_count[26] = u_events.g_counter[26].u_counter.count;
    u_events.g_counter[27].u_counter.count = CountMax - CountWidth'($urandom_range(4));
    m_count[27] = u_events.g_counter[27].u_counter.count;
  endtask

  task automatic drive_units();
    int pick;
    clip_valid = $urandom_range(2) != 0;
    clip_index = beat_t'($urandom);
    clip_bits = InputsPerBeat'($urandom) & InputsPerBeat'($urandom);
    clip_rd_index = SlotWidth'($urandom);
    clip_clear = $urandom_range(5) == 0;
    clip_clear_index = $urandom_range(2) == 0 ? {clip_prev_index, 3'($urandom)} :
        SlotWidth'($urandom);
    clip_capture = $urandom_range(20) == 0;
    clip_pair = 4'($urandom);

    frame_err = $urandom_range(3) == 0;
    frame_err_kind = frame_err_e'($urandom_range(1, 3));
    {acm_overrun, drop, aborted, sent, commit_applied, commit_discarded, group_done} = 7'($urandom) &
        7'($urandom);
    outcome_valid = $urandom_range(2) == 0;
    outcome = outcome_e'($urandom_range(5));
    stale = $urandom_range(3) == 0;
    stale_slot = slot_t'($urandom);
    solve_done = $urandom_range(3) == 0;
    sat_count = $urandom_range(3) == 0 ? 4'($urandom) : 4'd0;
    {export_done, export_skipped, export_truncated, write_error, ring_error, stats_done,
     stats_skipped} = 7'($urandom) & 7'($urandom);
    window_timeout = $urandom_range(3) == 0;
    blanked = $urandom_range(2) == 0;
    reseed = $urandom_range(4) == 0;

    wen = $urandom_range(3) == 0;
    pick = $urandom_range(9);
    if (pick < 5) ap_word = {GroupCounter, 5'($urandom)};
    else if (pick < 7) ap_word = WordIrqStatus;
    else if (pick < 8) ap_word = WordIrqEnable;
    else if (pick < 9) ap_word = WordStaleSlots;
    else ap_word = reg_word_t'($urandom);
    ap_data = $urandom | $urandom;
    stats_capture = $urandom_range(20) == 0;
    stats_pair = 4'($urandom_range(RecordPairs - 1));
  endtask

  // a valid stays high with its payload until the handshake seen at the falling edge
  logic aw_taken;
  logic w_taken;
  logic ar_taken;

  always @(negedge clk) begin
    aw_taken = awvalid && awready;
    w_taken  = wvalid && wready;
    ar_taken = arvalid && arready;
  end

  task automatic drive_host(int phase);
    if (!awvalid || aw_taken) begin
      awvalid = $urandom_range(phase) == 0;
      awaddr  = AxilAddrWidth'($urandom);
    end
    if (!wvalid || w_taken) begin
      wvalid = $urandom_range(phase) == 0;
      wdata  = $urandom;
      wstrb  = 4'($urandom);
    end
    if (!arvalid || ar_taken) begin
      arvalid = $urandom_range(phase) == 0;
      araddr  = AxilAddrWidth'($urandom);
    end
    bready = $urandom_range(phase) == 0;
    rready = $urandom_range(phase) == 0;
  endtask

  // pair every accepted address or data beat, then stop
  task automatic drain_host();
    int addresses;
    int data;
    addresses = aw_q.size() + int'(awvalid && !aw_taken);
    data = w_q.size() + int'(wvalid && !w_taken);
    if (!awvalid || aw_taken) awvalid = data > aw_q.size();
    if (!wvalid || w_taken) wvalid = addresses > w_q.size();
    if (!arvalid || ar_taken) arvalid = 0;
    bready = 1;
    rready = 1;
  endtask

  task automatic quiet_units();
    clip_valid = 0;
    clip_clear = 0;
    clip_capture = 0;
    frame_err = 0;
    {acm_overrun, drop, aborted, sent, commit_applied, commit_discarded, group_done} = '0;
    outcome_valid = 0;
    stale = 0;
    solve_done = 0;
    sat_count = '0;
    {export_done, export_skipped, export_truncated, write_error, ring_error, stats_done,
     stats_skipped} = '0;
    window_timeout = 0;
    blanked = 0;
    reseed = 0;
    wen = 0;
    stats_capture = 0;
  endtask

  task automatic quiet_host();
    awvalid = 0;
    wvalid  = 0;
    arvalid = 0;
    bready  = 0;
    rready  = 0;
  endtask

  int seed;

  initial begin
    seed = Seed;
    m_clip_copied = 1'b0;
    m_count_copied = 1'b0;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    quiet_units();
    quiet_host();
    rst_n = 0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1;

    for (int c = 0; c < Cycles; c++) begin
      @(posedge clk);
      #1;
      if (c == ResetCycle) begin
        rst_n = 0;
        quiet_units();
        quiet_host();
        repeat (3) @(posedge clk);
        #1;
        rst_n = 1;
      end
      if (c % 4000 == 100) preload();
      drive_units();
      drive_host(c % 3000 < 1500 ? 0 : 3);
    end
    quiet_units();
    repeat (200) begin
      drain_host();
      @(posedge clk);
      #1;
    end
    wait (window_done);

    $display("clip counters: saturated events %0d, clears on an event %0d, clears at the top %0d",
             clip_saturated_events, clip_clears_on_event, clip_clears_at_max);
    $display("event counters: saturated updates %0d, clears on an event %0d",
             count_saturated_events, count_clears_on_event);
    $display("irq clears on an event %0d, stale clears on an event %0d", irq_clears_on_event,
             stale_clears_on_event);
    $display("host writes %0d (%0d behind a response, %0d issued late), reads %0d", writes_done,
             writes_behind_response, writes_issued_late, reads_done);
    $display(
        "blanking counters: saturated updates %0d %0d %0d, clears on an event %0d %0d %0d, nonzero record pairs %0d",
        blank_saturated_events[0], blank_saturated_events[1], blank_saturated_events[2],
        blank_clears_on_event[0], blank_clears_on_event[1], blank_clears_on_event[2],
        blank_record_pairs);
    foreach (blank_saturated_events[i]) begin
      if (blank_saturated_events[i] == 0 || blank_clears_on_event[i] == 0) begin
        fail("blanking counter coverage incomplete");
      end
    end
    if (blank_record_pairs == 0) fail("blanking record pairs not checked");
    if (clip_saturated_events == 0 || clip_clears_on_event == 0 || count_saturated_events == 0 ||
        count_clears_on_event == 0 || irq_clears_on_event == 0 || stale_clears_on_event == 0 ||
        writes_behind_response == 0 || writes_issued_late == 0 || reads_done < 100) begin
      fail("coverage incomplete");
    end
    if (aw_q.size() != 0 || w_q.size() != 0 || b_q.size() != 0 || r_q.size() != 0) begin
      fail("host transfers outstanding");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
