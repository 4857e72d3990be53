module qh_bf_out
  import qh_pkg::*;
  import qh_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // scaled beats, and an abort placed after every beat that precedes it
    input logic      in_valid,
    input out_beat_t in_beat,
    input logic      abort,

    // beam output
    output logic                        m_axis_tvalid,
    input  logic                        m_axis_tready,
    output logic [AxisOutDataWidth-1:0] m_axis_tdata,
    output logic                        m_axis_tlast,
    output logic [AxisOutUserWidth-1:0] m_axis_tuser,

    // event pulses
    qh_bf_csr_if.bf csr
);

  spec_e spec_state;
  spec_e spec_current;
  logic drop_pending;

  logic hold_valid;
  out_beat_t hold;
  logic hold_drop;

  logic abort_admitted;
  logic start;
  logic admit;
  logic refuse;
  logic take;

  logic fifo_push;
  logic fifo_pop;
  logic [AxisOutDataWidth-1:0] data_out;
  logic fifo_empty;
  logic [FifoCountWidth-1:0] fifo_count;
  logic [OutIndexWidth-1:0] write_index;
  logic [OutIndexWidth-1:0] read_index;
  logic read_first;

  logic terminator;
  logic open_drop;
  logic mark_push;
  out_mark_t mark_in;
  logic mark_pop;
  out_mark_t mark_out;
  logic mark_empty;
  logic read_terminator;

  // only the checker uses the full flags and the queue count, because admission
  // keeps room in both fifos
  // verilator lint_off UNUSEDSIGNAL
  logic data_full;
  logic mark_full;
  logic [MarkCountWidth-1:0] mark_count;
  // verilator lint_on UNUSEDSIGNAL

  // an abort ends the spectrum before this cycle's beat is looked at
  assign abort_admitted = abort && spec_state == SpecAdmitted;
  assign spec_current = abort ? SpecIdle : spec_state;

  // held beat push
  assign fifo_push = hold_valid && (in_valid || hold.last || abort_admitted);

  assign terminator = hold.last || abort_admitted;

  // whole-spectrum admission
  assign start = in_valid && in_beat.first;
  assign admit = FifoCountWidth'(fifo_count + FifoCountWidth'(hold_valid)) <=
      FifoCountWidth'(AdmitLimit);
  assign refuse = start && !admit;
  assign take = in_valid && (in_beat.first ? admit : spec_current == SpecAdmitted);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spec_state   <= SpecIdle;
      drop_pending <= 1'b0;
      hold_valid   <= 1'b0;
    end else begin
      spec_state <= spec_current;
      if (start) begin
        spec_state <= admit ? SpecAdmitted : SpecRefused;
      end
      if (in_valid && in_beat.last) begin
        spec_state <= SpecIdle;
      end

      if (refuse) begin
        drop_pending <= 1'b1;
      end else if (start) begin
        drop_pending <= 1'b0;
      end

      if (take) begin
        hold_valid <= 1'b1;
      end else if (fifo_push) begin
        hold_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      hold <= in_beat;
      hold_drop <= drop_pending;
    end
  end

  // event pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr.drop <= 1'b0;
      csr.sent <= 1'b0;
      csr.aborted <= 1'b0;
    end else begin
      csr.drop <= refuse;
      csr.sent <= fifo_push && hold.last;
      csr.aborted <= abort;
    end
  end

  // write position and drop flag
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
      open_drop   <= 1'b0;
    end else if (fifo_push) begin
      write_index <= terminator ? '0 : write_index + 1'b1;
      if (hold.first) begin
        open_drop <= hold_drop;
      end
    end
  end

  qh_fifo #(
      .Width(AxisOutDataWidth),
      .Depth(OutFifoDepth)
  ) u_data_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (fifo_push),
      .wdata(hold.data),
      .full (data_full),
      .pop  (fifo_pop),
      .rdata(data_out),
      .empty(fifo_empty),
      .count(fifo_count)
  );

  // an aborted spectrum has at least one channel, so its terminator is never a
  // first beat and its end entry can take the drop flag from open_drop
  assign mark_push = fifo_push && terminator;
  assign mark_in   = '{drop: open_drop, last_channel: write_index[OutIndexWidth-1:PairIndexWidth]};

  qh_fifo #(
      .Width($bits(out_mark_t)),
      .Depth(MarkDepth)
  ) u_mark_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (mark_push),
      .wdata(mark_in),
      .full (mark_full),
      .pop  (mark_pop),
      .rdata(mark_out),
      .empty(mark_empty),
      .count(mark_count)
  );

  // stream side
  assign m_axis_tvalid = rst_n && !fifo_empty;
  assign fifo_pop = m_axis_tvalid && m_axis_tready;
  assign read_first = read_index == '0;
  assign m_axis_tdata = data_out;

  // with the queue empty, the reader is inside the spectrum still being written
  assign read_terminator = !mark_empty &&
      read_index == {mark_out.last_channel, PairIndexWidth'(PairsPerChannel - 1)};
  assign mark_pop = fifo_pop && read_terminator;

  assign m_axis_tlast = m_axis_tvalid && read_terminator;
  assign m_axis_tuser[UserDrop] = m_axis_tvalid && read_first &&
      (mark_empty ? open_drop : mark_out.drop);
  assign m_axis_tuser[UserError] = m_axis_tvalid && read_terminator &&
      mark_out.last_channel != channel_t'(NumChannels - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_index <= '0;
    end else if (fifo_pop) begin
      read_index <= m_axis_tlast ? '0 : read_index + 1'b1;
    end
  end

endmodule
