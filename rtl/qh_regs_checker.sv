module qh_regs_checker
  import qh_pkg::*;
  import qh_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     s_axil_awvalid,
    input logic                     s_axil_awready,
    input logic                     s_axil_wvalid,
    input logic                     s_axil_wready,
    input logic                     s_axil_bvalid,
    input logic                     s_axil_bready,
    input logic [              1:0] s_axil_bresp,
    input logic                     s_axil_arvalid,
    input logic                     s_axil_arready,
    input logic [AxilAddrWidth-1:0] s_axil_araddr,
    input logic                     s_axil_rvalid,
    input logic                     s_axil_rready,
    input logic [AxilDataWidth-1:0] s_axil_rdata,
    input logic [              1:0] s_axil_rresp,

    input logic               wstore_req,
    input logic               wstore_rvalid,
    input logic               wstore_wait,
    input logic [       31:0] wstore_addr,
    input logic               qstore_req,
    input logic               qstore_rvalid,
    input logic               qstore_wait,
    input logic [       31:0] qstore_addr,
    input logic               tbl_wr,
    input logic               tbl_commit,
    input logic [NumIrqs-1:0] irq_status,
    input logic [NumIrqs-1:0] irq_enable,
    input logic               irq,

    input logic        boundary,
    input logic [15:0] stats_period,
    input logic        stats_due,
    input logic        stats_capture,
    input logic        stats_busy,

    input logic [7:0] export_period,
    input logic       period_written,

    input logic                           wen,
    input reg_word_t                      ap_word,
    input blank_cfg_t                     blank_cfg,
    input snap_count_t                    blank_limit,
    input logic                           blanked,
    input logic                           reseed,
    input logic                           blank_outcome,
    input logic        [  CountWidth-1:0] blanked_count,
    input logic        [  CountWidth-1:0] reseed_count,
    input logic        [  CountWidth-1:0] outcome_count,
    input stats_beat_t                    stats_rd_beat,
    input logic        [AxiDataWidth-1:0] stats_rd_data
);

  localparam int unsigned OpenWidth = 3;

  // accepted addresses and data not yet answered
  logic [OpenWidth-1:0] aw_open;
  logic [OpenWidth-1:0] w_open;
  logic [OpenWidth-1:0] ar_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open <= '0;
      w_open  <= '0;
      ar_open <= '0;
    end else begin
      aw_open <= aw_open + OpenWidth'(s_axil_awvalid && s_axil_awready) -
          OpenWidth'(s_axil_bvalid && s_axil_bready);
      w_open <= w_open + OpenWidth'(s_axil_wvalid && s_axil_wready) -
          OpenWidth'(s_axil_bvalid && s_axil_bready);
      ar_open <= ar_open + OpenWidth'(s_axil_arvalid && s_axil_arready) -
          OpenWidth'(s_axil_rvalid && s_axil_rready);
    end
  end

  // quiet in reset, ready in the first cycle after it
  reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  reset_no_response :
  assert property (@(posedge clk) !rst_n |->
    !s_axil_bvalid && !s_axil_rvalid && !wstore_req && !qstore_req && !tbl_wr && !tbl_commit);

  ready_after_reset :
  assert property (@(posedge clk) rst_n && $past(
      !rst_n
  ) |-> s_axil_awready && s_axil_wready && s_axil_arready);

  // responses hold until taken
  b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // a response answers an accepted request, one read and one write at a time
  b_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid |-> aw_open != '0 && w_open != '0);

  write_depth :
  assert property (@(posedge clk) disable iff (!rst_n) aw_open <= 2 && w_open <= 2);

  r_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_open == 1);

  one_read :
  assert property (@(posedge clk) disable iff (!rst_n) ar_open != '0 |-> !s_axil_arready);

  // memory windows: one request, address held until its data
  wstore_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) wstore_req |=> !wstore_req);

  wstore_single :
  assert property (@(posedge clk) disable iff (!rst_n) wstore_req |-> !$past(wstore_wait));

  wstore_answered :
  assert property (@(posedge clk) disable iff (!rst_n) wstore_rvalid |-> wstore_wait);

  wstore_addr_held :
  assert property (@(posedge clk) disable iff (!rst_n) wstore_wait && $past(
      wstore_wait
  ) |-> $stable(
      wstore_addr
  ));

  qstore_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) qstore_req |=> !qstore_req);

  qstore_single :
  assert property (@(posedge clk) disable iff (!rst_n) qstore_req |-> !$past(qstore_wait));

  qstore_answered :
  assert property (@(posedge clk) disable iff (!rst_n) qstore_rvalid |-> qstore_wait);

  qstore_addr_held :
  assert property (@(posedge clk) disable iff (!rst_n) qstore_wait && $past(
      qstore_wait
  ) |-> $stable(
      qstore_addr
  ));

  // window reads: the answer bound and late answers
  localparam logic [AxilAddrWidth-1:0] WstoreFirst = 20'h40000;
  localparam logic [AxilAddrWidth-1:0] WstoreEnd = 20'h90500;
  localparam logic [AxilAddrWidth-1:0] QstoreFirst = 20'ha0000;
  localparam logic [AxilAddrWidth-1:0] QstoreEnd = 20'ha4000;
  localparam int unsigned ReadLimit = WindowWaitLimit + 6;
  localparam logic [1:0] RespSlverr = 2'b10;

  logic [WindowTimerWidth-1:0] read_age;
  logic                        read_wstore;
  logic                        read_qstore;
  logic                        rvalid_held;
  logic                        r_new;
  logic                        wstore_owed;
  logic                        qstore_owed;
  logic                        wstore_late_q;
  logic                        qstore_late_q;
  logic                        wstore_late;
  logic                        qstore_late;

  // a response is new unless the one before it is still waiting for rready
  assign r_new       = s_axil_rvalid && !rvalid_held;
  assign wstore_late = wstore_late_q || (r_new && wstore_owed);
  assign qstore_late = qstore_late_q || (r_new && qstore_owed);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_age      <= '0;
      read_wstore   <= 1'b0;
      read_qstore   <= 1'b0;
      rvalid_held   <= 1'b0;
      wstore_owed   <= 1'b0;
      qstore_owed   <= 1'b0;
      wstore_late_q <= 1'b0;
      qstore_late_q <= 1'b0;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        read_age    <= WindowTimerWidth'(1);
        read_wstore <= s_axil_araddr >= WstoreFirst && s_axil_araddr < WstoreEnd;
        read_qstore <= s_axil_araddr >= QstoreFirst && s_axil_araddr < QstoreEnd;
      end else if (read_age != '1) begin
        read_age <= read_age + 1'b1;
      end
      rvalid_held <= s_axil_rvalid && !s_axil_rready;
      if (wstore_req) wstore_owed <= 1'b1;
      else if (wstore_rvalid) wstore_owed <= 1'b0;
      if (qstore_req) qstore_owed <= 1'b1;
      else if (qstore_rvalid) qstore_owed <= 1'b0;
      wstore_late_q <= wstore_late && !wstore_rvalid;
      qstore_late_q <= qstore_late && !qstore_rvalid;
    end
  end

  read_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_open != '0 && !s_axil_rvalid |-> 32'(read_age) < ReadLimit);

  wstore_req_for_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    wstore_req |-> ar_open != '0 && !s_axil_rvalid && read_wstore && !wstore_owed);

  qstore_req_for_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    qstore_req |-> ar_open != '0 && !s_axil_rvalid && read_qstore && !qstore_owed);

  // a late answer may meet only a register read, a read of the other memory or a timeout
  wstore_late_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    wstore_rvalid && wstore_late |=> !r_new || !read_wstore ||
        s_axil_rresp == RespSlverr && s_axil_rdata == '0);

  qstore_late_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    qstore_rvalid && qstore_late |=> !r_new || !read_qstore ||
        s_axil_rresp == RespSlverr && s_axil_rdata == '0);

  // WINDOW_TIMEOUT is set by a window read answered with SLVERR and by nothing else
  logic window_slverr;

  assign window_slverr = r_new && (read_wstore || read_qstore) && s_axil_rresp == RespSlverr;

  window_timeout_set :
  assert property (@(posedge clk) disable iff (!rst_n)
    window_slverr |=> irq_status[IrqWindowTimeout]);

  window_timeout_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && irq_status[IrqWindowTimeout] && !$past(
      irq_status[IrqWindowTimeout]
  ) |-> $past(
      window_slverr
  ));

  // table strobes are single pulses
  tbl_wr_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_wr |=> !tbl_wr);

  tbl_commit_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_commit |=> !tbl_commit);

  // statistics records come due at boundaries only, and a record on the bus keeps its copy
  stats_due_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
    stats_due |-> boundary && stats_period != '0);
  stats_capture_free :
  assert property (@(posedge clk) disable iff (!rst_n) stats_capture |-> stats_due && !stats_busy);
  stats_every_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) boundary && stats_period == 16'd1 && !$past(
      stats_period != 16'd1
  ) |-> stats_due);

  // the export period takes a new value only with its strobe
  export_period_strobed :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && export_period != $past(
      export_period
  ) |-> period_written);

  // irq follows enabled status by one cycle
  irq_follows :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq == |$past(
      irq_status & irq_enable
  ));

  // blanking registers: reset values, and a change only by a write of their own word
  blank_cfg_t blank_cfg_reset;

  always_comb begin
    blank_cfg_reset           = '0;
    blank_cfg_reset.enable    = BlankControlReset.enable;
    blank_cfg_reset.threshold = BlankControlReset.threshold;
    blank_cfg_reset.shift     = BlankControlReset.shift;
    blank_cfg_reset.hold      = BlankControlReset.hold;
    blank_cfg_reset.run_limit = BlankRunWidth'(BlankRunReset);
  end

  blank_reset :
  assert property (@(posedge clk) rst_n && $past(
      !rst_n
  ) |-> blank_cfg == blank_cfg_reset && blank_limit == SnapCountWidth'(BlankLimitReset));

  blank_control_written :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && {blank_cfg.enable, blank_cfg.threshold, blank_cfg.shift, blank_cfg.hold} != $past(
      {blank_cfg.enable, blank_cfg.threshold, blank_cfg.shift, blank_cfg.hold}
  ) |-> $past(
      wen && ap_word == WordBlankControl
  ));

  blank_run_written :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && blank_cfg.run_limit != $past(
      blank_cfg.run_limit
  ) |-> $past(
      wen && ap_word == WordBlankRun
  ));

  blank_floor_written :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && blank_cfg.floor != $past(
      blank_cfg.floor
  ) |-> $past(
      wen && ap_word == WordBlankFloor
  ));

  blank_limit_written :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && blank_limit != $past(
      blank_limit
  ) |-> $past(
      wen && ap_word == WordBlankLimit
  ));

  c_regs_blank_control_write :
  cover property (@(posedge clk) disable iff (!rst_n) wen && ap_word == WordBlankControl);
  c_regs_blank_run_write :
  cover property (@(posedge clk) disable iff (!rst_n) wen && ap_word == WordBlankRun);
  c_regs_blank_floor_write :
  cover property (@(posedge clk) disable iff (!rst_n) wen && ap_word == WordBlankFloor);
  c_regs_blank_limit_write :
  cover property (@(posedge clk) disable iff (!rst_n) wen && ap_word == WordBlankLimit);

  // blanking counters, each pulse counted in the cycle after it
  localparam logic [CountWidth-1:0] CountMax = '1;

  logic                                     counts_valid;
  logic [BlankCounters-1:0]                 blank_pulse;
  logic [BlankCounters-1:0]                 blank_event_q;
  logic [BlankCounters-1:0]                 blank_counted_q;
  logic [BlankCounters-1:0]                 blank_clear;
  logic [BlankCounters-1:0]                 blank_clear_q;
  logic [BlankCounters-1:0][CountWidth-1:0] blank_counts;
  logic [BlankCounters-1:0][CountWidth-1:0] blank_counts_q;

  assign blank_pulse  = {blank_outcome, reseed, blanked};
  assign blank_counts = {outcome_count, reseed_count, blanked_count};

  for (genvar i = 0; i < BlankCounters; i++) begin : g_blank_clear
    assign blank_clear[i] = wen && ap_word == {GroupCounter, 5'(StatsFirstCounters + i)};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counts_valid    <= 1'b0;
      blank_event_q   <= '0;
      blank_counted_q <= '0;
    end else begin
      counts_valid    <= 1'b1;
      blank_event_q   <= blank_pulse;
      blank_counted_q <= blank_event_q;
    end
    blank_clear_q  <= blank_clear;
    blank_counts_q <= blank_counts;
  end

  for (genvar i = 0; i < BlankCounters; i++) begin : g_blank_count
    blank_count_step :
    assert property (@(posedge clk) disable iff (!rst_n) counts_valid |-> blank_counts[i] == (
        blank_clear_q[i] ? CountWidth'(blank_counted_q[i]) :
        blank_counts_q[i] == CountMax ? CountMax :
        blank_counts_q[i] + CountWidth'(blank_counted_q[i])));
  end

  c_regs_blank_blanked_count :
  cover property (@(posedge clk) disable iff (!rst_n) blank_event_q[0]);
  c_regs_blank_reseed_count :
  cover property (@(posedge clk) disable iff (!rst_n) blank_event_q[1]);
  c_regs_blank_outcome_count :
  cover property (@(posedge clk) disable iff (!rst_n) blank_event_q[2]);
  c_regs_blank_clear_on_event :
  cover property (@(posedge clk) disable iff (!rst_n) (blank_clear & blank_event_q) != '0);

  // the record's blanking beats read the counters of its capture cycle
  localparam int unsigned RecordBlankBeat = StatsBeats - 3;

  logic [BlankCounters-1:0][CountWidth-1:0] blank_copy;
  logic                                     copy_valid;
  logic                                     blank_beat_q1;
  logic                                     blank_beat_q2;
  logic                                     second_beat_q1;
  logic [ AxiDataWidth-1:0]                 blank_beat_data;

  always_ff @(posedge clk) begin
    if (stats_capture) blank_copy <= blank_counts;
    second_beat_q1  <= stats_rd_beat == stats_beat_t'(RecordBlankBeat + 1);
    blank_beat_data <= second_beat_q1 ? {32'd0, blank_copy[2]} : {blank_copy[1], blank_copy[0]};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_valid    <= 1'b0;
      blank_beat_q1 <= 1'b0;
      blank_beat_q2 <= 1'b0;
    end else begin
      if (stats_capture) copy_valid <= 1'b1;
      blank_beat_q1 <= stats_rd_beat == stats_beat_t'(RecordBlankBeat) ||
          stats_rd_beat == stats_beat_t'(RecordBlankBeat + 1);
      blank_beat_q2 <= blank_beat_q1 && copy_valid;
    end
  end

  blank_record_beats :
  assert property (@(posedge clk) disable iff (!rst_n) blank_beat_q2 |-> stats_rd_data == blank_beat_data);

  c_regs_blank_record_nonzero :
  cover property (@(posedge clk) disable iff (!rst_n) blank_beat_q2 && stats_rd_data != '0);

endmodule
