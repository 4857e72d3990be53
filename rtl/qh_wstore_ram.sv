module qh_wstore_ram
  import qh_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
          qh_wproj_if.wstore      wproj,
          qh_wstore_csr_if.wstore csr,

    // weight read stage 1
    input logic     s1_valid,
    input channel_t s1_channel,
    input beat_t    s1_beat,
    input slot_t    s1_slot,
    input logic     s1_projected,
    input logic     s1_bank,
    input logic     s1_read_shift,

    // staging and groups
    input  logic                              group_active,
    input  logic                              inside_group_channel,
    input  channel_t                          group_channel,
    input  logic        [BeatsPerChannel-1:0] row_written,
    input  logic                              shift_written,
    input  weight_row_t [BeatsPerChannel-1:0] stage_rows,
    input  shift_word_t                       stage_shift,
    input  logic        [    NumChannels-1:0] loaded,
    output logic                              start_block,
    output logic        [BeatsPerChannel-1:0] row_take,
    output logic                              shift_take,

    // host window
    input  logic           host_want_quiescent,
    input  beat_t          host_quiescent_beat,
    input  channel_t       host_quiescent_channel,
    input  logic           host_want_projected,
    input  logic     [7:0] host_projected_row,
    input  logic           host_want_shift,
    input  channel_t       host_shift_channel,
    output logic           host_grant,

    // ram data
    output weight_row_t [BeatsPerChannel-1:0] quiescent_rdata,
    output weight_row_t                       projected_rdata,
    output shift_word_t                       shift_rdata,

    // bank bits and commit status
    input logic [NumSlots-1:0] active_bank,
    input logic                commit_done,
    input logic                commit_applied,
    input logic                commit_discarded,
    input logic                group_done
);

  localparam int unsigned RowWidth = $bits(weight_row_t);
  localparam int unsigned ShiftWordWidth = $bits(shift_word_t);
  localparam int unsigned ProjectedRows = 2 * NumSlots * BeatsPerChannel;
  localparam int unsigned ProjectedAddrWidth = $clog2(ProjectedRows);
  localparam int unsigned SelectGroupWidth = 64;
  localparam int unsigned SelectGroups = RowWidth / SelectGroupWidth;

  typedef logic [ProjectedAddrWidth-1:0] projected_addr_t;

  // projector lock
  wstore_lock_e lock_state;
  channel_t lock_channel;
  logic lock_accept;
  logic lock_read;
  logic lock_gnt;
  logic lock_loaded;
  logic [BeatsPerChannel-1:0] q_take;
  logic q_rvalid;
  logic [SelectGroups-1:0][BeatsPerChannel-1:0] q_rvalid_select;
  logic [BeatsPerChannel-1:0][RowWidth-1:0] quiescent_bits;
  logic [RowWidth-1:0] q_rdata_bits;
  logic p_take;

  // host grants
  logic [BeatsPerChannel-1:0] host_quiescent_grant;
  logic host_projected_grant;
  logic host_shift_grant;

  // ram ports
  logic [BeatsPerChannel-1:0] bf_quiescent;
  logic bf_projected;
  logic bf_shift;
  logic [BeatsPerChannel-1:0] quiescent_en;
  channel_t [BeatsPerChannel-1:0] quiescent_addr;
  logic projected_en;
  projected_addr_t projected_addr;
  logic shift_en;
  channel_t shift_addr;

  // group start block
  assign start_block = inside_group_channel ||
      (lock_state != LockIdle && lock_channel == group_channel) ||
      (lock_accept && wproj.lock_channel == group_channel);

  // projector lock
  assign lock_accept = rst_n && wproj.lock_req && lock_state == LockIdle &&
      !(group_active && group_channel == wproj.lock_channel);
  assign lock_read = lock_state == LockRead && !bf_shift;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_state <= LockIdle;
      lock_gnt   <= 1'b0;
    end else begin
      case (lock_state)
        LockIdle: begin
          if (lock_accept) begin
            lock_state <= LockRead;
          end
        end
        LockRead: begin
          if (lock_read) begin
            lock_state <= LockHeld;
          end
        end
        default: begin
          if (wproj.unlock) begin
            lock_state <= LockIdle;
          end
        end
      endcase
      lock_gnt <= lock_read;
    end
  end

  always_ff @(posedge clk) begin
    if (lock_accept) begin
      lock_channel <= wproj.lock_channel;
    end
  end

  // no group of the locked channel can run, so its loaded bit holds from lock_read to unlock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_loaded <= 1'b0;
    end else if (lock_read) begin
      lock_loaded <= loaded[lock_channel];
    end
  end

  assign wproj.lock_gnt = rst_n && lock_gnt;
  assign wproj.lock_shift = shift_rdata;
  assign wproj.lock_loaded = lock_loaded;

  // arbitration, weight read first
  always_comb begin
    for (int beat = 0; beat < BeatsPerChannel; beat++) begin
      bf_quiescent[beat] = s1_valid && !s1_projected && s1_beat == beat_t'(beat);
    end
  end
  assign bf_projected = s1_valid && s1_projected;
  assign bf_shift = s1_valid && s1_read_shift;

  always_comb begin
    for (int beat = 0; beat < BeatsPerChannel; beat++) begin
      q_take[beat] = rst_n && wproj.q_req && lock_state == LockHeld &&
          wproj.q_beat == beat_t'(beat) && !bf_quiescent[beat];
      row_take[beat] = group_active && !row_written[beat] && !bf_quiescent[beat] && !q_take[beat];
      host_quiescent_grant[beat] = host_want_quiescent && host_quiescent_beat == beat_t'(beat) &&
          !bf_quiescent[beat] && !q_take[beat] && !row_take[beat];
    end
  end

  assign p_take = rst_n && wproj.p_req && !bf_projected;
  assign host_projected_grant = host_want_projected && !bf_projected && !p_take;
  assign shift_take = group_active && !shift_written && !bf_shift && !lock_read;
  assign host_shift_grant = host_want_shift && !bf_shift && !lock_read && !shift_take;
  assign host_grant = |host_quiescent_grant || host_projected_grant || host_shift_grant;

  // quiescent ram per beat
  for (genvar beat = 0; beat < BeatsPerChannel; beat++) begin : g_quiescent
    always_comb begin
      if (bf_quiescent[beat]) begin
        quiescent_addr[beat] = s1_channel;
      end else if (q_take[beat]) begin
        quiescent_addr[beat] = lock_channel;
      end else if (row_take[beat]) begin
        quiescent_addr[beat] = group_channel;
      end else begin
        quiescent_addr[beat] = host_quiescent_channel;
      end
    end

    assign quiescent_en[beat] = bf_quiescent[beat] || q_take[beat] || row_take[beat] ||
        host_quiescent_grant[beat];

    qh_ram_1rw #(
        .Width(RowWidth),
        .Depth(NumChannels)
    ) u_quiescent (
        .clk  (clk),
        .en   (quiescent_en[beat]),
        .we   (row_take[beat]),
        .addr (quiescent_addr[beat]),
        .wdata(stage_rows[beat]),
        .rdata(quiescent_rdata[beat])
    );
  end

  // projected bank rams
  always_comb begin
    if (bf_projected) begin
      projected_addr = {s1_bank, s1_slot, s1_beat};
    end else if (p_take) begin
      projected_addr = {!active_bank[wproj.p_slot], wproj.p_slot, wproj.p_beat};
    end else begin
      projected_addr = host_projected_row;
    end
  end

  assign projected_en = bf_projected || p_take || host_projected_grant;

  qh_ram_1rw #(
      .Width(RowWidth),
      .Depth(ProjectedRows)
  ) u_projected (
      .clk  (clk),
      .en   (projected_en),
      .we   (p_take),
      .addr (projected_addr),
      .wdata(wproj.p_wdata),
      .rdata(projected_rdata)
  );

  assign wproj.p_gnt = p_take;

  // shift table
  always_comb begin
    if (bf_shift) begin
      shift_addr = s1_channel;
    end else if (lock_read) begin
      shift_addr = lock_channel;
    end else if (shift_take) begin
      shift_addr = group_channel;
    end else begin
      shift_addr = host_shift_channel;
    end
  end

  assign shift_en = bf_shift || lock_read || shift_take || host_shift_grant;

  qh_ram_1rw #(
      .Width(ShiftWordWidth),
      .Depth(NumChannels)
  ) u_shift (
      .clk  (clk),
      .en   (shift_en),
      .we   (shift_take),
      .addr (shift_addr),
      .wdata(stage_shift),
      .rdata(shift_rdata)
  );

  // projector quiescent reads
  assign wproj.q_gnt = |q_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q_rvalid <= 1'b0;
    end else begin
      q_rvalid <= |q_take;
    end
  end

  // the select is copied per 64 output bits, because one register fanned out
  // to all 1,536 bits was the worst path of the layout
  for (genvar group = 0; group < SelectGroups; group++) begin : g_read_select
    (* keep *)
    always_ff @(posedge clk) begin
      if (|q_take) begin
        for (int beat = 0; beat < BeatsPerChannel; beat++) begin
          q_rvalid_select[group][beat] <= wproj.q_beat == beat_t'(beat);
        end
      end
    end
  end

  assign quiescent_bits = quiescent_rdata;

  always_comb begin
    q_rdata_bits = '0;
    for (int group = 0; group < SelectGroups; group++) begin
      for (int beat = 0; beat < BeatsPerChannel; beat++) begin
        q_rdata_bits[group*SelectGroupWidth+:SelectGroupWidth] |=
            {SelectGroupWidth{q_rvalid_select[group][beat]}} &
            quiescent_bits[beat][group*SelectGroupWidth+:SelectGroupWidth];
      end
    end
  end

  assign wproj.q_rvalid = rst_n && q_rvalid;
  assign wproj.q_rdata = weight_row_t'(q_rdata_bits);

  // commit outcome and status
  assign wproj.commit_done = rst_n && commit_done;
  assign wproj.commit_applied = commit_applied;
  assign csr.commit_applied = rst_n && commit_applied;
  assign csr.commit_discarded = rst_n && commit_discarded;
  assign csr.group_done = rst_n && group_done;

endmodule
