module qh_dma_export_formal
  import qh_pkg::*;
#(
    parameter bit ReadyBus = 1'b0,
    parameter bit CheckAxi = 1'b1,
    parameter int unsigned GapLimit = 8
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

  // a bus that is always ready
  if (ReadyBus) begin : g_ready
    always_comb begin
      if (rst_n) begin
        assume (awready && wready && acc_gnt);
        assume (bvalid == (owed != '0));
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

  // progress: no stall while a record runs, and a bounded record of either kind
  // The cycle that reports a record done is free, so the next record may start in it.
  if (ReadyBus) begin : g_progress
    logic close_due;
    logic busy;
    logic stats_record;
    logic [$clog2(GapLimit+1)-1:0] gap;
    logic [9:0] beats;
    logic [5:0] bursts;
    assign close_due = close_valid && export_enable[close_info.slot];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        busy <= 1'b0;
        stats_record <= 1'b0;
        gap <= '0;
        beats <= '0;
        bursts <= '0;
      end else if (!busy || export_done || stats_done) begin
        busy <= close_due || stats_due;
        stats_record <= !close_due;
        gap <= '0;
        beats <= '0;
        bursts <= '0;
      end else begin
        gap <= aw_take || w_take ? '0 : gap + 1'b1;
        beats <= beats + 10'(w_take);
        bursts <= bursts + 6'(aw_take);
      end
    end

    always_comb begin
      if (started && rst_n) begin
        a_done_when_busy : assert (!export_done || (busy && !stats_record));
        a_stats_done_when_busy : assert (!stats_done || (busy && stats_record));
        a_stats_busy : assert (stats_busy == (busy && stats_record && !stats_done));
        a_gap : assert (gap < GapLimit);
        a_beats : assert (beats <= (stats_record ? 10'(StatsBeats) : 10'(RecordBeats)));
        a_bursts : assert (bursts <= (stats_record ? 6'(StatsBurstCount) : 6'(BurstCount)));
      end
    end
  end

endmodule
