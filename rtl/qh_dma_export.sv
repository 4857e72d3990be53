module qh_dma_export
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // settings and events
    // verilator lint_off UNUSEDSIGNAL
    // records sit on 8 KB boundaries, so the low bits are ignored
    input  logic [AxiAddrWidth-1:0] export_base,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [    NumSlots-1:0] export_enable,
    input  logic [             7:0] export_period,
    input  logic                    export_period_written,
    input  logic [            15:0] aw_timeout,
    output logic                    export_done,
    output logic                    export_skipped,
    output logic                    export_truncated,
    output logic                    write_error,

    // statistics records, 4 KB aligned
    // verilator lint_off UNUSEDSIGNAL
    input  logic        [AxiAddrWidth-1:0] stats_base,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                           stats_due,
    output logic                           stats_busy,
    output logic                           stats_done,
    output logic                           stats_skipped,
    output stats_beat_t                    stats_rd_beat,
    input  logic        [AxiDataWidth-1:0] stats_rd_data,

    // write address
    output logic                    awvalid,
    input  logic                    awready,
    output logic [AxiAddrWidth-1:0] awaddr,
    output logic [             7:0] awlen,

    // write data
    output logic                      wvalid,
    input  logic                      wready,
    output logic [  AxiDataWidth-1:0] wdata,
    output logic [AxiDataWidth/8-1:0] wstrb,
    output logic                      wlast,

    // write response
    input  logic       bvalid,
    output logic       bready,
    input  logic [1:0] bresp,

    qh_close_if.exporter   close,
    qh_acc_rd_if.requester acc
);

  localparam int unsigned RecordBeats = TriEntries + 2;
  localparam int unsigned RecordBeatWidth = $clog2(RecordBeats);
  localparam int unsigned BurstBeats = AxiMaxBurst;
  localparam int unsigned BurstBytes = BurstBeats * AxiDataWidth / 8;
  localparam int unsigned BurstCount = (RecordBeats + BurstBeats - 1) / BurstBeats;
  localparam int unsigned BurstWidth = $clog2(BurstCount);
  localparam int unsigned LastBurstBeats = RecordBeats - (BurstCount - 1) * BurstBeats;
  localparam int unsigned StatsBurstCount = (StatsBeats + BurstBeats - 1) / BurstBeats;
  localparam int unsigned StatsLastBurstBeats = StatsBeats - (StatsBurstCount - 1) * BurstBeats;
  localparam int unsigned RecordStrideWidth = 13;
  localparam int unsigned StatsPageWidth = 12;
  localparam int unsigned OutstandingWidth = 6;
  localparam logic [1:0] RespOkay = 2'b00;

  // long enough for a record on an idle bus, short against a spectrum
  localparam int unsigned HoldLimit = 1024;
  localparam int unsigned HoldWidth = $clog2(HoldLimit + 1);

  typedef enum logic [2:0] {
    StIdle,
    StAddr,
    StData,
    StWaitResponses,
    StFinish
  } state_e;

  state_e state;
  logic idle;
  logic stats_record;
  // the export has no use for the magnitude OR
  // verilator lint_off UNUSEDSIGNAL
  close_info_t info;
  // verilator lint_on UNUSEDSIGNAL
  logic [15:0] sequence_number;
  logic [15:0] stats_sequence;
  logic [BurstWidth-1:0] burst;
  logic [RecordBeatWidth-1:0] record_beat;
  logic [4:0] burst_beat;
  logic [15:0] wait_cycles;
  logic timed_out;
  logic truncated;
  logic [OutstandingWidth-1:0] outstanding;

  // per-slot close count for the export period
  logic [NumSlots-1:0][7:0] close_count;
  logic [NumSlots-1:0] export_enable_q;
  logic [NumSlots-1:0] count_restart;
  logic close_enabled;
  logic close_restart;
  logic close_due;
  // the finish cycle follows the last response, so a record can start in it
  assign idle = state == StIdle || state == StFinish;

  assign count_restart = {NumSlots{export_period_written}} | (export_enable & ~export_enable_q);
  assign close_enabled = close.valid && export_enable[close.info.slot];
  assign close_restart = count_restart[close.info.slot];

  // A close in a restart cycle is the first of the new count. The restart term stays out of the
  // add and compare, because close.info is the unit's worst setup path.
  assign close_due = close_enabled && (export_period <= 8'd1 ||
      (!close_restart && close_count[close.info.slot] + 8'd1 >= export_period));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_count <= '0;
      export_enable_q <= '0;
    end else begin
      export_enable_q <= export_enable;
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (count_restart[slot]) close_count[slot] <= '0;
      end
      if (close_enabled) begin
        if (close_due) close_count[close.info.slot] <= '0;
        else if (close_restart) close_count[close.info.slot] <= 8'd1;
        else close_count[close.info.slot] <= close_count[close.info.slot] + 8'd1;
      end
    end
  end

  // row buffer, one triangle row at a time
  acc_row_t row_buffer;
  tri_row_idx_t buffer_row;
  logic buffer_valid;
  logic read_pending;
  logic [$clog2(TriRowEntries)-1:0] entry_lane;
  tri_row_idx_t entry_row;
  logic [RecordBeatWidth-1:0] entry_index;
  assign entry_index = record_beat - 1'b1;
  assign entry_row   = tri_row_idx_t'(entry_index >> $clog2(TriRowEntries));
  assign entry_lane  = entry_index[$clog2(TriRowEntries)-1:0];

  // statistics beats, read ahead of the bus
  logic stats_head_valid;
  logic [AxiDataWidth-1:0] stats_head;
  logic stats_start;
  logic w_take;

  qh_dma_stats u_stats (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (stats_start),
      .active    (stats_busy),
      .rd_beat   (stats_rd_beat),
      .rd_data   (stats_rd_data),
      .head_valid(stats_head_valid),
      .head_data (stats_head),
      .pop       (stats_record && w_take)
  );

  logic is_header;
  logic is_status;
  logic is_last_burst;
  logic beat_ready;
  logic need_read;
  assign is_header = record_beat == '0;
  assign is_status = record_beat == (stats_record ? RecordBeatWidth'(StatsBeats - 1) :
      RecordBeatWidth'(RecordBeats - 1));
  assign is_last_burst = burst == (stats_record ? BurstWidth'(StatsBurstCount - 1) :
      BurstWidth'(BurstCount - 1));
  assign need_read = !stats_record && !is_header && !is_status && !truncated && !timed_out &&
      !(buffer_valid && buffer_row == entry_row);
  assign beat_ready = state == StData && (stats_record ? stats_head_valid : !need_read);

  assign w_take = beat_ready && (!wvalid || wready);

  logic burst_end;
  always_comb begin
    if (!is_last_burst) begin
      burst_end = burst_beat == 5'(BurstBeats - 1);
    end else if (stats_record) begin
      burst_end = burst_beat == 5'(StatsLastBurstBeats - 1);
    end else begin
      burst_end = burst_beat == 5'(LastBurstBeats - 1);
    end
  end

  // acc read request, held until granted
  assign acc.req  = state == StData && need_read && !read_pending;
  assign acc.slot = info.slot;
  assign acc.row  = entry_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_valid <= 1'b0;
      read_pending <= 1'b0;
      buffer_row   <= '0;
      row_buffer   <= '0;
    end else begin
      if (idle) buffer_valid <= 1'b0;
      if (acc.req && acc.gnt) read_pending <= 1'b1;
      if (acc.rvalid && read_pending) begin
        read_pending <= 1'b0;
        buffer_valid <= 1'b1;
        buffer_row   <= entry_row;
        row_buffer   <= acc.rdata;
      end
    end
  end

  // the acm waits for the rows of a slot that it would overwrite in the same pass
  logic [HoldWidth-1:0] hold_cycles;
  logic rows_read;
  assign rows_read = buffer_valid && buffer_row == tri_row_idx_t'(TriRows - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) hold_cycles <= '0;
    else if (idle) hold_cycles <= '0;
    else if (hold_cycles != HoldWidth'(HoldLimit)) hold_cycles <= hold_cycles + 1'b1;
  end

  assign close.export_hold = (state == StAddr || state == StData) && !stats_record &&
      !rows_read && !truncated && !timed_out && hold_cycles != HoldWidth'(HoldLimit);
  assign close.export_slot = info.slot;

  // record sequencing
  logic all_responses;
  logic aw_take;
  logic b_take;
  logic last_response;
  assign aw_take = awvalid && awready;
  assign b_take = bvalid && bready;
  assign all_responses = outstanding == '0 || (outstanding == OutstandingWidth'(1) && b_take);
  assign last_response = state == StWaitResponses && all_responses && !(wvalid && !wready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= StIdle;
      stats_record <= 1'b0;
      info <= '0;
      sequence_number <= '0;
      stats_sequence <= '0;
      burst <= '0;
      record_beat <= '0;
      burst_beat <= '0;
      wait_cycles <= '0;
      timed_out <= 1'b0;
      truncated <= 1'b0;
      awvalid <= 1'b0;
      awaddr <= '0;
      awlen <= '0;
      wvalid <= 1'b0;
      wdata <= '0;
      wstrb <= '0;
      wlast <= 1'b0;
    end else begin
      if (wvalid && wready) wvalid <= 1'b0;

      unique case (state)
        StIdle, StFinish: begin
          if (state == StFinish) begin
            if (stats_record) stats_sequence <= stats_sequence + 16'd1;
            else sequence_number <= sequence_number + 16'd1;
            state <= StIdle;
          end
          if (close_due || stats_due) begin
            stats_record <= !close_due;
            burst <= '0;
            record_beat <= '0;
            burst_beat <= '0;
            wait_cycles <= '0;
            timed_out <= 1'b0;
            truncated <= 1'b0;
            state <= StAddr;
          end
          // The base is read once per record and each burst steps on from it, so a base written
          // while a record is on the bus applies from the next record.
          if (close_due) begin
            info <= close.info;
            awaddr <= {export_base[AxiAddrWidth-1:RecordStrideWidth], {RecordStrideWidth{1'b0}}} +
                AxiAddrWidth'({close.info.slot, {RecordStrideWidth{1'b0}}});
          end else if (stats_due) begin
            awaddr <= {stats_base[AxiAddrWidth-1:StatsPageWidth], {StatsPageWidth{1'b0}}};
          end
        end

        StAddr: begin
          // the final burst carries the status beat, so it waits for every earlier response
          if (!awvalid && (!is_last_burst || all_responses)) begin
            awvalid <= 1'b1;
            if (stats_record) begin
              awlen <= is_last_burst ? 8'(StatsLastBurstBeats - 1) : 8'(BurstBeats - 1);
            end else begin
              awlen <= is_last_burst ? 8'(LastBurstBeats - 1) : 8'(BurstBeats - 1);
            end
          end else if (aw_take) begin
            awvalid <= 1'b0;
            awaddr  <= awaddr + AxiAddrWidth'(BurstBytes);
            state   <= StData;
          end else if (awvalid && burst == '0 && aw_timeout != '0) begin
            // the address stays up until taken, because AXI forbids withdrawing it
            wait_cycles <= wait_cycles + 16'd1;
            if (wait_cycles + 16'd1 >= aw_timeout) timed_out <= 1'b1;
          end
        end

        StData: begin
          if (w_take) begin
            wvalid <= 1'b1;
            wlast  <= burst_end;
            wstrb  <= '1;
            if (stats_record) begin
              wdata <= is_status ? {stats_sequence, 47'd0, 1'b1} :
                  {stats_head[63:16], is_header ? stats_sequence : stats_head[15:0]};
            end else if (is_header) begin
              wdata <= {
                sequence_number,
                1'b0,
                info.clip_count,
                1'b0,
                info.snap_count,
                info.gen,
                3'b000,
                info.slot
              };
            end else if (is_status) begin
              wdata <= {sequence_number, 17'd0, info.blank_count, 14'd0, truncated, !truncated};
            end else begin
              wdata <= row_buffer[entry_lane];
              if (truncated || timed_out) wstrb <= '0;
            end
            if (timed_out) wstrb <= '0;

            record_beat <= record_beat + 1'b1;
            burst_beat  <= burst_beat + 5'd1;
            if (burst_end) begin
              burst_beat <= '0;
              burst <= burst + 1'b1;
              if (timed_out || is_last_burst) state <= StWaitResponses;
              else state <= StAddr;
            end
          end
        end

        StWaitResponses: begin
          if (last_response) state <= StFinish;
        end

        default: state <= StIdle;
      endcase

      // a stale row means the next pass got there first
      if (acc.rvalid && read_pending && acc.stale) truncated <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) outstanding <= '0;
    else outstanding <= outstanding + OutstandingWidth'(aw_take) - OutstandingWidth'(b_take);
  end

  assign bready = rst_n;
  assign write_error = b_take && bresp != RespOkay;
  // a timed-out record and a busy skip can land together, so the second waits a cycle
  logic busy_skip;
  logic timeout_skip;
  logic deferred_skip;
  assign busy_skip = close_due && !idle;
  assign timeout_skip = last_response && timed_out && !stats_record;

  always_ff @(posedge clk) begin
    if (!rst_n) deferred_skip <= 1'b0;
    else deferred_skip <= busy_skip && (timeout_skip || deferred_skip);
  end

  // registered, because the skip decision follows the close information straight from the acm
  always_ff @(posedge clk) begin
    if (!rst_n) export_skipped <= 1'b0;
    else export_skipped <= busy_skip || timeout_skip || deferred_skip;
  end
  assign export_done = state == StFinish && !timed_out && !stats_record;
  assign export_truncated = state == StFinish && !timed_out && !stats_record && truncated;

  // statistics skips, where a covariance record due in the same cycle wins
  logic stats_busy_skip;
  logic stats_timeout_skip;
  logic stats_deferred_skip;
  assign stats_start = stats_due && idle && !close_due;
  assign stats_busy_skip = stats_due && !stats_start;
  assign stats_timeout_skip = last_response && timed_out && stats_record;
  assign stats_busy = !idle && stats_record;
  assign stats_done = state == StFinish && !timed_out && stats_record;

  always_ff @(posedge clk) begin
    if (!rst_n) stats_deferred_skip <= 1'b0;
    else stats_deferred_skip <= stats_busy_skip && (stats_timeout_skip || stats_deferred_skip);
  end

  // registered like export_skipped, because close_due reaches stats_busy_skip from close.info
  always_ff @(posedge clk) begin
    if (!rst_n) stats_skipped <= 1'b0;
    else stats_skipped <= stats_busy_skip || stats_timeout_skip || stats_deferred_skip;
  end

endmodule
