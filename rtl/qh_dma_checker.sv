module qh_dma_checker
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    m_axi_awvalid,
    input logic                    m_axi_awready,
    input logic [AxiAddrWidth-1:0] m_axi_awaddr,
    input logic [             7:0] m_axi_awlen,
    input logic                    m_axi_wvalid,
    input logic                    m_axi_wready,
    input logic                    m_axi_wlast,
    input logic [AxiDataWidth-1:0] m_axi_wdata,
    input logic                    m_axi_arvalid,
    input logic                    m_axi_arready,
    input logic [AxiAddrWidth-1:0] m_axi_araddr,
    input logic [             7:0] m_axi_arlen,
    input logic                    m_axi_rvalid,
    input logic                    m_axi_rready,
    input logic                    m_axi_rlast,
    input logic                    wload_st_wr,
    input logic                    wload_group_req,
    input logic                    wload_busy,

    input logic        ring_enable,
    input logic [15:0] ring_size,
    input logic [15:0] ring_tail,
    input logic [15:0] ring_head,
    input logic        ring_busy,
    input logic        ring_error,

    input logic  [NumSlots-1:0]      export_enable,
    input logic  [         7:0]      export_period,
    input logic                      period_written,
    input logic                      close_valid,
    input slot_t                     close_slot,
    input logic  [NumSlots-1:0][7:0] close_count,

    input logic        [AxiAddrWidth-1:12] stats_page,
    input logic                            stats_due,
    input logic                            stats_start,
    input logic                            stats_busy,
    input logic                            stats_skipped,
    input logic                            stats_done,
    input logic                            export_hold,
    input logic                            export_done,
    input logic                            export_busy,
    input stats_beat_t                     stats_rd_beat,
    input logic        [              2:0] stats_fill,
    input logic                            stats_pop,
    input logic                            stats_head_valid,

    input logic        record_start,
    input logic        record_stats,
    input snap_count_t blank_count
);

  localparam int unsigned PageBytes = 4096;
  localparam int unsigned BeatBytes = AxiDataWidth / 8;

  function automatic logic crosses_page(logic [11:0] offset, logic [7:0] len);
    return ({1'b0, offset} + 13'((32'(len) + 1) * BeatBytes)) > 13'(PageBytes);
  endfunction

  // address channels hold until taken
  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ));
  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ));
  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wlast
  ));

  // burst shape
  aw_burst_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awlen < 8'(AxiMaxBurst) && !crosses_page(
      m_axi_awaddr[11:0], m_axi_awlen
  ));
  ar_burst_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> m_axi_arlen < 8'(AxiMaxBurst) && !crosses_page(
      m_axi_araddr[11:0], m_axi_arlen
  ));

  // wlast on the beat the burst length calls for; w may trail aw by two bursts
  logic [1:0][7:0] aw_lengths;
  logic [1:0] aw_pending;
  logic [7:0] w_beat;
  logic aw_take;
  logic w_take;
  logic w_done;
  assign aw_take = m_axi_awvalid && m_axi_awready;
  assign w_take  = m_axi_wvalid && m_axi_wready;
  assign w_done  = w_take && m_axi_wlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_lengths <= '0;
      aw_pending <= '0;
      w_beat <= '0;
    end else begin
      aw_pending <= aw_pending + 2'(aw_take) - 2'(w_done);
      if (w_done) aw_lengths[0] <= aw_lengths[1];
      if (aw_take) begin
        if (aw_pending - 2'(w_done) == 2'd0) aw_lengths[0] <= m_axi_awlen;
        else aw_lengths[1] <= m_axi_awlen;
      end
      if (w_take) w_beat <= m_axi_wlast ? 8'd0 : w_beat + 8'd1;
    end
  end

  wlast_position :
  assert property (@(posedge clk) disable iff (!rst_n)
    w_take |-> aw_pending != 2'd0 && m_axi_wlast == (w_beat == aw_lengths[0]));
  aw_depth :
  assert property (@(posedge clk) disable iff (!rst_n) aw_take |-> aw_pending != 2'd2 || w_done);

  // one read burst at a time
  logic read_open;
  always_ff @(posedge clk) begin
    if (!rst_n) read_open <= 1'b0;
    else if (m_axi_arvalid && m_axi_arready) read_open <= 1'b1;
    else if (m_axi_rvalid && m_axi_rready && m_axi_rlast) read_open <= 1'b0;
  end

  single_read :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> !read_open);

  // statistics records share the write side one record at a time, each in the page it started in
  logic [AxiAddrWidth-1:12] record_page;
  always_ff @(posedge clk) begin
    if (stats_start) record_page <= stats_page;
  end

  stats_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && stats_busy |-> m_axi_awaddr[AxiAddrWidth-1:12] == record_page);
  stats_due_answered :
  assert property (@(posedge clk) disable iff (!rst_n) stats_due && !stats_start |=> stats_skipped);
  stats_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) stats_start |-> !export_busy && !stats_busy);
  stats_skip_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    stats_due && (export_busy || stats_busy) |=> stats_skipped);

  // skips owed, one per due that did not start and one per record that ended timed out
  // Two causes in one cycle are reported in the two cycles that follow.
  logic stats_busy_q;
  logic stats_missed_q;
  logic stats_timed_out;
  logic [1:0] skips_owed_q;
  logic [2:0] skips_owed;
  assign stats_timed_out = stats_busy_q && !stats_busy && !stats_done;
  assign skips_owed = 3'(skips_owed_q) + 3'(stats_missed_q) + 3'(stats_timed_out);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stats_busy_q   <= 1'b0;
      stats_missed_q <= 1'b0;
      skips_owed_q   <= '0;
    end else begin
      stats_busy_q   <= stats_busy;
      stats_missed_q <= stats_due && !stats_start;
      skips_owed_q   <= 2'(skips_owed - 3'(stats_skipped));
    end
  end

  stats_skip_caused :
  assert property (@(posedge clk) disable iff (!rst_n) stats_skipped |-> skips_owed != '0);
  stats_skip_prompt :
  assert property (@(posedge clk) disable iff (!rst_n) skips_owed != '0 |-> stats_skipped);
  stats_skips_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) skips_owed <= 3'd2);

  stats_runs :
  assert property (@(posedge clk) disable iff (!rst_n) stats_start |=> stats_busy);
  stats_alone :
  assert property (@(posedge clk) disable iff (!rst_n) stats_busy |-> !export_hold && !export_done);
  stats_done_ends :
  assert property (@(posedge clk) disable iff (!rst_n) stats_done |-> $fell(stats_busy));

  // record beats read ahead, within the buffer
  stats_read_range :
  assert property (@(posedge clk) disable iff (!rst_n) stats_rd_beat <= stats_beat_t'(StatsBeats));
  stats_fill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) stats_fill <= 3'(StatsReadLatency + 1));
  stats_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) stats_pop |-> stats_head_valid);

  // header and status beats of each record, found by counting its beats on the bus
  localparam int unsigned RecordBeats = TriEntries + 2;

  logic [$clog2(RecordBeats)-1:0] record_beat;
  logic [                   15:0] header_sequence;
  logic                           header_beat;
  logic                           status_beat;

  assign header_beat = w_take && record_beat == '0;
  assign status_beat = w_take && 32'(record_beat) == (record_stats ? StatsBeats : RecordBeats) - 1;

  always_ff @(posedge clk) begin
    if (!rst_n) record_beat <= '0;
    else if (record_start) record_beat <= '0;
    else if (w_take) record_beat <= record_beat + 1'b1;
    if (header_beat) header_sequence <= record_stats ? m_axi_wdata[15:0] : m_axi_wdata[63:48];
  end

  stats_header_format :
  assert property (@(posedge clk) disable iff (!rst_n) header_beat && record_stats |->
      m_axi_wdata[23:16] == 8'(StatsFormat));
  cov_status_beat :
  assert property (@(posedge clk) disable iff (!rst_n) status_beat && !record_stats |->
      m_axi_wlast && m_axi_wdata[63:48] == header_sequence && m_axi_wdata[47:31] == '0 &&
      m_axi_wdata[30:16] == blank_count && m_axi_wdata[15:2] == '0 &&
      m_axi_wdata[1] != m_axi_wdata[0]);
  stats_status_beat :
  assert property (@(posedge clk) disable iff (!rst_n) status_beat && record_stats |->
      m_axi_wlast && m_axi_wdata[63:48] == header_sequence && m_axi_wdata[47:0] == 48'd1);

  // ring busy while entries are queued, read or still in the store
  logic ring_enable_q;
  logic ring_stopped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_enable_q <= 1'b0;
      ring_stopped  <= 1'b0;
    end else begin
      ring_enable_q <= ring_enable;
      if (ring_error) ring_stopped <= 1'b1;
      else if (!ring_enable) ring_stopped <= 1'b0;
    end
  end

  ring_busy_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_enable && ring_enable_q && !ring_stopped && ring_head != ring_tail |=> ring_busy);
  ring_busy_reading :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid || read_open |=> ring_busy);
  ring_busy_store :
  assert property (@(posedge clk) disable iff (!rst_n) wload_busy |-> ring_busy);

  // an enabled ring keeps head and tail inside it
  ring_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_enable && ring_enable_q |-> ring_head < ring_size && ring_tail < ring_size);

  // export counts restart at a period write and when a slot is enabled
  // the causes are registered, so that both sides of each check are flops sampled alike
  logic [NumSlots-1:0] export_enable_q;
  logic                period_written_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      export_enable_q  <= '0;
      period_written_q <= 1'b0;
    end else begin
      export_enable_q  <= export_enable;
      period_written_q <= period_written;
    end
  end

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_count
    logic first_close;
    logic first_close_q;
    logic enable_rise_q;
    assign first_close = close_valid && close_slot == slot_t'(slot) && export_enable[slot] &&
        export_period > 8'd1;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        first_close_q <= 1'b0;
        enable_rise_q <= 1'b0;
      end else begin
        first_close_q <= first_close;
        enable_rise_q <= export_enable[slot] && !export_enable_q[slot];
      end
    end

    count_restart_period :
    assert property (@(posedge clk) disable iff (!rst_n)
      period_written_q |-> close_count[slot] == 8'(first_close_q));
    count_restart_enable :
    assert property (@(posedge clk) disable iff (!rst_n)
      enable_rise_q |-> close_count[slot] == 8'(first_close_q));
  end

  // staging belongs to the store while a group is written
  staging_free :
  assert property (@(posedge clk) disable iff (!rst_n) wload_st_wr |-> !wload_busy);
  group_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) wload_group_req |-> !wload_busy);

endmodule
