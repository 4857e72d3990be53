module qh_dma_export_formal
  import qh_pkg::*;
#(
    parameter bit FairBus = 1'b0,
    parameter bit CheckAxi = 1'b1,
    parameter int unsigned WaitLimit = 16
) (
    input logic clk,
    input logic rst_n,

    input logic [AxiAddrWidth-1:0] export_base,
    input logic [    NumSlots-1:0] export_enable,
    input logic [             7:0] export_period,
    input logic                    export_period_written,
    input logic [            15:0] aw_timeout,

    input logic       awready,
    input logic       wready,
    input logic       bvalid,
    input logic [1:0] bresp,

    input logic        close_valid,
    input close_info_t close_info,

    input logic     acc_gnt,
    input acc_row_t acc_rdata,
    input logic     acc_stale,

    input logic [AxiAddrWidth-1:0] stats_base,
    input logic                    stats_due,
    input logic [AxiDataWidth-1:0] stats_rd_data
);

  localparam int unsigned RecordBeats = TriEntries + 2;
  localparam int unsigned BurstCount = (RecordBeats + AxiMaxBurst - 1) / AxiMaxBurst;
  localparam int unsigned StatsBurstCount = (StatsBeats + AxiMaxBurst - 1) / AxiMaxBurst;

  logic export_done;
  logic export_skipped;
  logic export_truncated;
  logic write_error;
  logic awvalid;
  logic [AxiAddrWidth-1:0] awaddr;
  logic [7:0] awlen;
  logic wvalid;
  logic [AxiDataWidth-1:0] wdata;
  logic [AxiDataWidth/8-1:0] wstrb;
  logic wlast;
  logic bready;
  logic stats_busy;
  logic stats_done;
  logic stats_skipped;
  stats_beat_t stats_rd_beat;

  qh_close_if close ();
  qh_acc_rd_if acc ();

  assign close.valid = close_valid;
  assign close.info = close_info;
  assign close.done = 1'b0;
  assign acc.gnt = acc_gnt;
  assign acc.rdata = acc_rdata;
  assign acc.stale = acc_stale;

  qh_dma_export u_export (
      .clk                  (clk),
      .rst_n                (rst_n),
      .export_base          (export_base),
      .export_enable        (export_enable),
      .export_period        (export_period),
      .export_period_written(export_period_written),
      .aw_timeout           (aw_timeout),
      .export_done          (export_done),
      .export_skipped       (export_skipped),
      .export_truncated     (export_truncated),
      .write_error          (write_error),
      .stats_base           (stats_base),
      .stats_due            (stats_due),
      .stats_busy           (stats_busy),
      .stats_done           (stats_done),
      .stats_skipped        (stats_skipped),
      .stats_rd_beat        (stats_rd_beat),
      .stats_rd_data        (stats_rd_data),
      .awvalid              (awvalid),
      .awready              (awready),
      .awaddr               (awaddr),
      .awlen                (awlen),
      .wvalid               (wvalid),
      .wready               (wready),
      .wdata                (wdata),
      .wstrb                (wstrb),
      .wlast                (wlast),
      .bvalid               (bvalid),
      .bready               (bready),
      .bresp                (bresp),
      .close                (close),
      .acc                  (acc)
  );

  // reset in the first cycle
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // handshakes
  logic aw_take;
  logic w_take;
  logic w_done;
  logic b_take;
  assign aw_take = awvalid && awready;
  assign w_take  = wvalid && wready;
  assign w_done  = w_take && wlast;
  assign b_take  = bvalid && bready;

  // accumulator reads answer at the fixed latency
  logic [AccReadLatency-1:0] acc_granted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_granted <= '0;
    end else begin
      acc_granted <= {acc_granted[AccReadLatency-2:0], acc.req && acc.gnt};
    end
  end

  assign acc.rvalid = acc_granted[AccReadLatency-1];

  // responses only for finished bursts
  logic [7:0] owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      owed <= owed + 8'(w_done) - 8'(b_take);
    end
  end

  always_comb begin
    if (rst_n && bvalid) assume (owed != '0);
  end

  // fair bus
  // Every wait lasts at most WaitLimit cycles: an address or a beat for its ready, an
  // accumulator request for its grant, and an owed response. A period of 0 or 1 makes every
  // enabled close due, so that the harness sees each record start.
  if (FairBus) begin : g_fair
    localparam int unsigned WaitWidth = $clog2(WaitLimit + 1);

    logic [WaitWidth-1:0] aw_stall;
    logic [WaitWidth-1:0] w_stall;
    logic [WaitWidth-1:0] b_stall;
    logic [WaitWidth-1:0] gnt_stall;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        aw_stall  <= '0;
        w_stall   <= '0;
        b_stall   <= '0;
        gnt_stall <= '0;
      end else begin
        aw_stall  <= awvalid && !awready ? aw_stall + 1'b1 : '0;
        w_stall   <= wvalid && !wready ? w_stall + 1'b1 : '0;
        b_stall   <= owed != '0 && !bvalid ? b_stall + 1'b1 : '0;
        gnt_stall <= acc.req && !acc.gnt ? gnt_stall + 1'b1 : '0;
      end
    end

    always_comb begin
      if (rst_n) begin
        if (awvalid && !awready) assume (aw_stall < WaitWidth'(WaitLimit));
        if (wvalid && !wready) assume (w_stall < WaitWidth'(WaitLimit));
        if (owed != '0 && !bvalid) assume (b_stall < WaitWidth'(WaitLimit));
        if (acc.req && !acc.gnt) assume (gnt_stall < WaitWidth'(WaitLimit));
        assume (export_period <= 8'd1);
      end
    end
  end

  // previous cycle
  logic past_valid;
  logic past_aw_wait;
  logic past_w_wait;
  logic [AxiAddrWidth-1:0] past_awaddr;
  logic [7:0] past_awlen;
  logic [AxiDataWidth-1:0] past_wdata;
  logic [AxiDataWidth/8-1:0] past_wstrb;
  logic past_wlast;

  always_ff @(posedge clk) begin
    past_valid   <= started && rst_n;
    past_aw_wait <= awvalid && !awready;
    past_w_wait  <= wvalid && !wready;
    past_awaddr  <= awaddr;
    past_awlen   <= awlen;
    past_wdata   <= wdata;
    past_wstrb   <= wstrb;
    past_wlast   <= wlast;
  end

  // address and data held until taken
  always_comb begin
    if (CheckAxi && past_valid && rst_n && past_aw_wait) begin
      a_aw_hold : assert (awvalid && awaddr == past_awaddr && awlen == past_awlen);
    end
    if (CheckAxi && past_valid && rst_n && past_w_wait) begin
      a_w_hold :
      assert (wvalid && wdata == past_wdata && wstrb == past_wstrb && wlast == past_wlast);
    end
  end

  // wlast on the beat the burst length calls for
  logic [1:0][7:0] aw_lengths;
  logic [1:0] aw_pending;
  logic [7:0] w_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_pending <= '0;
      w_beat <= '0;
    end else begin
      aw_pending <= aw_pending + 2'(aw_take) - 2'(w_done);
      if (w_take) w_beat <= wlast ? 8'd0 : w_beat + 8'd1;
    end
    if (w_done) aw_lengths[0] <= aw_lengths[1];
    if (aw_take) begin
      if (aw_pending - 2'(w_done) == 2'd0) aw_lengths[0] <= awlen;
      else aw_lengths[1] <= awlen;
    end
  end

  always_comb begin
    if (CheckAxi && started && rst_n) begin
      if (w_take) begin
        a_w_after_aw : assert (aw_pending != 2'd0);
        a_wlast : assert (wlast == (w_beat == aw_lengths[0]));
      end
      if (aw_take) begin
        a_aw_ahead : assert (aw_pending != 2'd2 || w_done);
      end
      if (awvalid) begin
        a_awlen : assert (awlen < 8'(AxiMaxBurst));
      end
      c_burst : cover (w_done && aw_pending == 2'd1);
      c_stats_burst : cover (w_done && stats_busy);
    end
  end

  // the covariance status beat carries the window's blanked count
  snap_count_t record_blank_count;
  logic        status_loaded;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_blank_count <= '0;
      status_loaded <= 1'b0;
    end else begin
      if (u_export.idle && u_export.close_due) record_blank_count <= close_info.blank_count;
      status_loaded <= u_export.w_take && u_export.is_status && !u_export.stats_record;
    end
  end

  always_comb begin
    if (CheckAxi && started && rst_n) begin
      a_record_blank : assert (record_blank_count == u_export.info.blank_count);
    end
    if (CheckAxi && past_valid && rst_n && status_loaded) begin
      a_status_blank :
      assert (wdata[47:31] == '0 && wdata[30:16] == record_blank_count && wdata[15:2] == '0);
    end
  end

  // export counts restart at a period write and when a slot is enabled
  logic [NumSlots-1:0] enable_q;
  logic [NumSlots-1:0] restarted;
  logic [NumSlots-1:0] first_close;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q <= '0;
      restarted <= '0;
      first_close <= '0;
    end else begin
      enable_q <= export_enable;
      restarted <= {NumSlots{export_period_written}} | (export_enable & ~enable_q);
      first_close <= '0;
      if (close_valid && export_enable[close_info.slot] && export_period > 8'd1) begin
        first_close[close_info.slot] <= 1'b1;
      end
    end
  end

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_count
    always_comb begin
      if (CheckAxi && started && rst_n && restarted[slot]) begin
        a_count_restart : assert (u_export.close_count[slot] == 8'(first_close[slot]));
      end
    end
  end

  // progress on the fair bus
  // An event is a beat loaded, an address taken or a response taken. Events come at most
  // GapLimit cycles apart, the longest gap being a last beat that waits for its ready and then
  // for its response. A record holds at most 598 events (covariance) or 183 (statistics), so it
  // ends within GapLimit cycles per event plus GapLimit, 20,366 and 6,256 cycles at WaitLimit 16.
  // The invariants below are for the induction, which starts from any state that meets them.
  if (FairBus) begin : g_progress
    localparam int unsigned GapLimit = 2 * WaitLimit + 2;
    localparam int unsigned RecordEvents = RecordBeats + 2 * BurstCount;
    localparam int unsigned StatsEvents = StatsBeats + 2 * StatsBurstCount;
    localparam int unsigned RecordLimit = GapLimit * (RecordEvents + 1);
    localparam int unsigned StatsLimit = GapLimit * (StatsEvents + 1);
    localparam int unsigned LastBurstBeats = RecordBeats - (BurstCount - 1) * AxiMaxBurst;
    localparam int unsigned StatsLastBurstBeats = StatsBeats - (StatsBurstCount - 1) * AxiMaxBurst;
    localparam logic [2:0] StIdle = 3'd0;
    localparam logic [2:0] StAddr = 3'd1;
    localparam logic [2:0] StData = 3'd2;
    localparam logic [2:0] StWaitResponses = 3'd3;
    localparam logic [2:0] StFinish = 3'd4;

    logic close_due;
    logic busy;
    logic stats_record;
    logic record_end;
    logic beat_load;
    logic [1:0] step_events;
    logic [$clog2(GapLimit + 1)-1:0] gap;
    logic [$clog2(RecordLimit + 1)-1:0] elapsed;
    logic [$clog2(RecordEvents + 1)-1:0] events;
    logic [9:0] beats;
    logic [5:0] bursts;
    assign close_due   = close_valid && export_enable[close_info.slot];
    assign record_end  = busy && u_export.idle;
    assign beat_load   = u_export.w_take;
    assign step_events = 2'(beat_load) + 2'(aw_take) + 2'(b_take);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        busy <= 1'b0;
        stats_record <= 1'b0;
        gap <= '0;
        elapsed <= '0;
        events <= '0;
        beats <= '0;
        bursts <= '0;
      end else if (!busy || record_end) begin
        busy <= close_due || stats_due;
        stats_record <= !close_due;
        gap <= '0;
        elapsed <= '0;
        events <= '0;
        beats <= '0;
        bursts <= '0;
      end else begin
        gap <= step_events != 2'd0 ? '0 : gap + 1'b1;
        elapsed <= elapsed + 1'b1;
        events <= events + $bits(events)'(step_events);
        beats <= beats + 10'(w_take);
        bursts <= bursts + 6'(aw_take);
      end
    end

    // export state as the invariants see it
    logic [2:0] state;
    logic kind_stats;
    logic timed_out;
    logic last_burst;
    logic [31:0] record_beat;
    logic [31:0] burst;
    logic [31:0] burst_beat;
    logic [31:0] outstanding;
    logic [31:0] total_beats;
    logic [31:0] total_bursts;
    logic [31:0] last_beats;
    logic [31:0] stats_claimed;
    assign state = u_export.state;
    assign kind_stats = u_export.stats_record;
    assign timed_out = u_export.timed_out;
    assign last_burst = u_export.is_last_burst;
    assign record_beat = 32'(u_export.record_beat);
    assign burst = 32'(u_export.burst);
    assign burst_beat = 32'(u_export.burst_beat);
    assign outstanding = 32'(u_export.outstanding);
    assign total_beats = kind_stats ? StatsBeats : RecordBeats;
    assign total_bursts = kind_stats ? StatsBurstCount : BurstCount;
    assign last_beats = kind_stats ? StatsLastBurstBeats : LastBurstBeats;
    assign stats_claimed = 32'(u_export.u_stats.claimed);

    always_comb begin
      if (started && rst_n) begin
        // record tracking
        a_done_when_busy : assert (!export_done || (record_end && !stats_record));
        a_stats_done_when_busy : assert (!stats_done || (record_end && stats_record));
        a_stats_busy : assert (stats_busy == (busy && stats_record && !record_end));
        a_busy_state : assert (state <= StFinish && busy == (state != StIdle));
        a_kind : assert (!busy || stats_record == kind_stats);

        // the bound
        a_gap : assert (!busy || gap < GapLimit);
        a_events : assert (!busy || events <= (stats_record ? StatsEvents : RecordEvents));
        a_elapsed : assert (!busy || 32'(elapsed) <= GapLimit * 32'(events) + 32'(gap));
        a_record_time : assert (!busy || elapsed < (stats_record ? StatsLimit : RecordLimit));

        // a record ends with every beat and response, and is reported
        if (record_end) begin
          a_end_reported :
          assert (kind_stats ? stats_done == !timed_out && (stats_skipped || !timed_out) :
              export_done == !timed_out && (export_skipped || !timed_out));
          a_end_bus :
          assert (owed == '0 && aw_pending == '0 && 32'(beats) == (timed_out ? AxiMaxBurst :
              total_beats) && 32'(bursts) == (timed_out ? 1 : total_bursts));
        end

        // beat and burst counters
        if (state == StAddr || state == StData) begin
          a_inv_burst : assert (burst < total_bursts && (!timed_out || burst == 0));
          a_inv_beat : assert (record_beat == burst * AxiMaxBurst + burst_beat);
          a_inv_burst_beat : assert (burst_beat < (last_burst ? last_beats : AxiMaxBurst));
        end
        if (state == StAddr) a_inv_addr_beat : assert (burst_beat == 0);
        if (state == StWaitResponses || state == StFinish) begin
          a_inv_end_count :
          assert (burst_beat == 0 && (timed_out ? burst == 1 && record_beat == AxiMaxBurst :
              burst == total_bursts && record_beat == total_beats));
        end
        if (busy) begin
          a_inv_bursts : assert (32'(bursts) == burst + 32'(state == StData));
          a_inv_beats : assert (32'(beats) + 32'(wvalid) == record_beat);
          a_inv_events : assert (32'(events) + outstanding == record_beat + 2 * 32'(bursts));
          a_inv_outstanding : assert (outstanding <= 32'(bursts));
        end

        // address, data and response channels
        a_inv_owed : assert (outstanding == 32'(owed) + 32'(aw_pending) && aw_pending != 2'd3);
        a_inv_aw_state : assert (!awvalid || state == StAddr);
        if (state == StIdle || state == StFinish) begin
          a_inv_quiet : assert (!wvalid && outstanding == 0);
        end
        if (state == StAddr) begin
          a_inv_addr_w :
          assert (32'(aw_pending) == 32'(wvalid) && (!wvalid || (wlast && burst != 0)));
          a_inv_addr_last : assert (!(awvalid && last_burst) || outstanding == 0);
        end
        if (state == StData) begin
          a_inv_data_w : assert (aw_pending == 2'd1 + 2'(wvalid && wlast));
          a_inv_data_wlast : assert (!(wvalid && wlast) || (burst_beat == 0 && burst != 0));
          a_inv_data_beat : assert (!(wvalid && !wlast) || burst_beat != 0);
          a_inv_data_last : assert (!last_burst || outstanding == 1);
        end
        if (state == StWaitResponses) begin
          a_inv_wait_w :
          assert (32'(aw_pending) == 32'(wvalid) && (!wvalid || wlast) && outstanding <= 1);
        end

        // accumulator reads and statistics reader
        a_inv_read : assert (u_export.read_pending == (acc_granted != '0) && acc_granted != '1);
        if (u_export.read_pending)
          a_inv_read_state : assert (state == StData && u_export.need_read);
        if (busy && kind_stats) begin
          a_inv_stats_reader :
          assert (stats_claimed <= 3 && 32'(u_export.u_stats.rd_beat) == record_beat + stats_claimed
              && 32'(u_export.u_stats.rd_beat) <= StatsBeats);
        end

        // the fair bus reaches the gap bound and ends a record
        c_gap_limit : cover (busy && gap == GapLimit - 1);
        c_timed_out_end : cover (record_end && timed_out && !kind_stats);
      end
    end
  end

endmodule
