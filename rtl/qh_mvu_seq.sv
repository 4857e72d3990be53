module qh_mvu_seq
  import qh_pkg::*;
  import qh_mvu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // commands, mgs on port 0
    input  logic     [NumLanes-1:0] req,
    input  vec_cmd_t [NumLanes-1:0] cmd,
    output logic     [NumLanes-1:0] gnt,

    // pipeline state
    input col_mask_t pend_v,
    input col_mask_t pend_z,
    input logic      inflight,
    input logic      renorm_busy,
    input logic      load_blocked,

    // triangle entries
    input  logic      entries_ready,
    output logic      entry_pop,
    output logic      mv_start,
    output col_mask_t mv_mask,

    // micro-op out
    output lane_ctl_t [   NumLanes-1:0] lane_ctl,
    output uop_meta_t                   meta,
    output src_a_e                      src_a,
    output src_b_e                      src_b,
    output src_c_e                      src_c,
    output logic      [VecColWidth-1:0] next_v_col,
    output logic      [  PairWidth-1:0] next_v_pair,
    output logic      [VecColWidth-1:0] next_z_col,
    output logic      [  PairWidth-1:0] next_z_pair,
    output mant_t                       scalar,
    output mant_t     [   NumLanes-1:0] data,

    // load, read and renormalization
    output logic                      load_en,
    output logic                      load_to_z,
    output logic  [  VecColWidth-1:0] load_col,
    output logic  [VecChunkWidth-1:0] load_group,
    output mant_t [     GroupLen-1:0] load_data,
    output logic                      renorm_en,
    output logic                      read_step,
    output logic                      read_half,
    output logic                      read_done,
    output logic                      matvec_done,
    output logic                      port
);

  localparam int unsigned RowWidth = VecElemWidth;
  localparam logic [RowWidth-1:0] LastRow = RowWidth'(NumInputs - 1);
  localparam logic [PairWidth-1:0] LastPair = PairWidth'(ElemPairs - 1);
  localparam logic [PairWidth-1:0] LastChunkPair = PairWidth'(ChunkPairs - 1);

  typedef enum logic [2:0] {
    SeqIdle,
    SeqRun,
    SeqDrain,
    SeqRenorm,
    SeqSettle
  } seq_state_e;

  typedef logic [VecCols-1:0][VecColWidth-1:0] col_list_t;

  // file read address of a micro-op
  typedef struct packed {
    logic [VecColWidth-1:0] v_col;
    logic [PairWidth-1:0]   v_pair;
    logic [VecColWidth-1:0] z_col;
    logic [PairWidth-1:0]   z_pair;
  } read_address_t;

  seq_state_e state_q;
  // verilator lint_off UNUSEDSIGNAL
  // the mask is used up at the grant, as the column list and the touched columns
  vec_cmd_t cmd_q;
  // verilator lint_on UNUSEDSIGNAL
  logic port_q;
  logic started_q;
  col_list_t list_q;
  logic [VecColWidth-1:0] last_item_q;
  logic [VecColWidth-1:0] item_q;
  logic [PairWidth-1:0] pair_q;
  logic [RowWidth-1:0] row_q;

  logic accept;
  logic take_port;
  vec_cmd_t next_cmd;
  col_list_t next_list;
  logic [VecColWidth-1:0] next_last;
  col_mask_t touch_v_q;
  col_mask_t touch_z_q;
  col_mask_t reads_v;
  col_mask_t reads_z;
  col_mask_t writes_v;
  col_mask_t writes_z;
  logic hazard;
  logic clear;
  logic issue;
  logic idle_slot;
  logic step_end;
  logic item_end;
  logic pair_end;
  logic row_end;
  logic run_end;
  logic renorm_end;
  logic cmd_done;
  logic matvec_active;
  logic [VecColWidth-1:0] item_last;
  logic [PairWidth-1:0] pair_last;
  logic [VecColWidth-1:0] col;
  logic [VecElemWidth-1:0] elem;
  logic step;
  logic [VecColWidth-1:0] item_step;
  logic [PairWidth-1:0] pair_step;
  logic [NumLanes-1:0][VecColWidth-1:0] first_col;
  read_address_t [NumLanes-1:0] port_read;
  read_address_t stepped_read;
  read_address_t held_read;
  read_address_t next_read;

  // mask to column list
  function automatic col_list_t list_of(col_mask_t mask, output logic [VecColWidth-1:0] last);
    col_list_t   list;
    int unsigned count;
    list  = '0;
    count = 0;
    last  = '0;
    for (int c = 0; c < VecCols; c++) begin
      if (mask[c]) begin
        list[count] = VecColWidth'(c);
        last = VecColWidth'(count);
        count++;
      end
    end
    return list;
  endfunction

  // A renormalization reads Z at the matvec's own column and pair, which is
  // the address a matvec micro-op already uses.
  function automatic read_address_t read_address(
      vec_op_e op, col_list_t x_col, col_list_t y_col, logic ext, logic [VecChunkWidth-1:0] chunk,
      logic [VecColWidth-1:0] column, logic [PairWidth-1:0] pair);
    read_address_t address;
    logic [PairWidth-1:0] chunk_pair;
    chunk_pair = {chunk[1:0], pair[1:0]};
    address = {column, pair, column, pair};
    case (op)
      VecDot: begin
        address.v_col  = x_col[column];
        address.v_pair = ext ? chunk_pair : pair;
        address.z_col  = y_col[column];
      end
      VecAxpy: begin
        address.v_col = x_col[column];
        address.z_col = y_col[column];
      end
      VecXmq:  address.v_pair = chunk_pair;
      VecRead: begin
        address.v_col  = x_col[0];
        address.v_pair = {chunk, pair[0]};
      end
      default: ;
    endcase
    return address;
  endfunction

  // arbitration, mgs first
  assign take_port = !req[0];
  assign next_cmd  = cmd[take_port];

  always_comb begin
    next_last = '0;
    if (next_cmd.op == VecScale || next_cmd.op == VecLoad || next_cmd.op == VecRead) begin
      next_list = '0;
      next_list[0] = next_cmd.x_col[0];
    end else begin
      next_list = list_of(next_cmd.mask, next_last);
    end
  end

  assign accept = (state_q == SeqIdle || cmd_done) && |req;
  assign gnt[0] = rst_n && accept && !take_port;
  assign gnt[1] = rst_n && accept && take_port;

  // registered read and write columns
  always_comb begin
    reads_v  = '0;
    reads_z  = '0;
    writes_v = '0;
    writes_z = '0;
    for (int p = 0; p < VecCols; p++) begin
      if (next_cmd.mask[p]) begin
        case (next_cmd.op)
          VecMatvec: begin
            reads_v[p]  = 1'b1;
            writes_z[p] = 1'b1;
          end
          VecXmq:  reads_v[p] = 1'b1;
          VecDot: begin
            if (next_cmd.x_in_z[p]) begin
              reads_z[next_cmd.x_col[p]] = 1'b1;
            end else begin
              reads_v[next_cmd.x_col[p]] = 1'b1;
            end
            if (!next_cmd.ext) begin
              reads_z[next_cmd.y_col[p]] = 1'b1;
            end
          end
          VecAxpy: begin
            reads_v[next_cmd.x_col[p]]  = 1'b1;
            reads_z[next_cmd.y_col[p]]  = 1'b1;
            writes_z[next_cmd.y_col[p]] = 1'b1;
          end
          default: ;
        endcase
      end
    end
    case (next_cmd.op)
      VecScale: begin
        reads_z[next_cmd.x_col[0]]  = 1'b1;
        writes_v[next_cmd.x_col[0]] = 1'b1;
      end
      VecLoad: begin
        writes_v[next_cmd.x_col[0]] = !next_cmd.to_z;
        writes_z[next_cmd.x_col[0]] = next_cmd.to_z;
      end
      VecRead: reads_v[next_cmd.x_col[0]] = 1'b1;
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      touch_v_q <= reads_v | writes_v;
      touch_z_q <= reads_z | writes_z;
    end
  end

  assign hazard = |(touch_v_q & pend_v) || |(touch_z_q & pend_z);
  assign clear  = started_q || (!hazard && (cmd_q.op != VecRead || !inflight));

  // loop limits
  always_comb begin
    item_last = last_item_q;
    pair_last = LastPair;
    case (cmd_q.op)
      VecMatvec: item_last = last_item_q == '0 ? VecColWidth'(1) : last_item_q;
      VecScale: item_last = '0;
      VecDot: pair_last = cmd_q.ext ? LastChunkPair : LastPair;
      VecXmq: pair_last = LastChunkPair;
      default: ;
    endcase
  end

  // a matvec step waits for both entries, and a one-column matvec idles every other cycle
  assign idle_slot = cmd_q.op == VecMatvec && item_q > last_item_q;
  assign step_end = item_q == item_last;
  assign issue = state_q == SeqRun && clear && (cmd_q.op != VecMatvec || item_q != '0 || entries_ready)
      && cmd_q.op != VecLoad && cmd_q.op != VecRead;
  assign item_end = step_end;
  assign pair_end = item_end && pair_q == pair_last;
  assign row_end = pair_end && (cmd_q.op != VecMatvec || row_q == LastRow);
  assign run_end = issue && row_end;
  assign renorm_end = state_q == SeqRenorm && pair_q == LastPair && item_q == last_item_q;

  assign entry_pop = issue && cmd_q.op == VecMatvec && step_end;
  assign mv_start = accept && next_cmd.op == VecMatvec;
  assign mv_mask = next_cmd.mask;

  // completion frees the command register in the same cycle
  always_comb begin
    cmd_done = 1'b0;
    case (state_q)
      SeqRun: begin
        if (cmd_q.op == VecLoad) begin
          cmd_done = load_en;
        end else if (cmd_q.op == VecRead) begin
          cmd_done = read_done;
        end else begin
          cmd_done = run_end && cmd_q.op != VecMatvec;
        end
      end
      SeqSettle: cmd_done = !renorm_busy;
      default:   ;
    endcase
  end

  // a load shares its file's write port with pair results and waits while one is written
  assign load_en = state_q == SeqRun && cmd_q.op == VecLoad && clear && !load_blocked;

  // read as two lane pairs
  assign read_step = state_q == SeqRun && cmd_q.op == VecRead && clear;
  assign read_half = pair_q[0];
  assign read_done = read_step && read_half;
  assign matvec_done = state_q == SeqSettle && !renorm_busy;
  assign port = port_q;

  // item and pair after a step
  always_comb begin
    item_step = item_q;
    pair_step = pair_q;
    case (state_q)
      SeqRun: begin
        if (cmd_q.op == VecRead) begin
          pair_step = pair_q + 1'b1;
        end else if (!item_end) begin
          item_step = item_q + 1'b1;
        end else begin
          item_step = '0;
          pair_step = pair_end ? '0 : pair_q + 1'b1;
        end
      end
      SeqDrain: begin
        item_step = '0;
        pair_step = '0;
      end
      SeqRenorm: begin
        if (pair_q != LastPair) begin
          pair_step = pair_q + 1'b1;
        end else begin
          pair_step = '0;
          item_step = item_q + 1'b1;
        end
      end
      default: ;
    endcase
  end

  assign step = (state_q == SeqRun && (issue || read_step)) || (state_q == SeqDrain && !inflight)
      || state_q == SeqRenorm;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= SeqIdle;
      port_q      <= 1'b0;
      started_q   <= 1'b0;
      item_q      <= '0;
      pair_q      <= '0;
      row_q       <= '0;
      last_item_q <= '0;
      list_q      <= '0;
    end else begin
      if (accept) begin
        state_q     <= SeqRun;
        port_q      <= take_port;
        started_q   <= 1'b0;
        item_q      <= '0;
        pair_q      <= '0;
        row_q       <= '0;
        last_item_q <= next_last;
        list_q      <= next_list;
      end else begin
        if (step) begin
          item_q <= item_step;
          pair_q <= pair_step;
        end
        case (state_q)
          SeqRun: begin
            if (issue) begin
              started_q <= 1'b1;
              if (pair_end) begin
                row_q <= row_q + 1'b1;
              end
              if (run_end && cmd_q.op == VecMatvec) begin
                state_q <= SeqDrain;
              end
            end
            if (read_step) begin
              started_q <= 1'b1;
            end
            if (cmd_done) begin
              state_q <= SeqIdle;
            end
          end
          SeqDrain: begin
            if (!inflight) begin
              state_q <= SeqRenorm;
            end
          end
          SeqRenorm: begin
            if (renorm_end) begin
              state_q <= SeqSettle;
            end
          end
          SeqSettle: begin
            if (cmd_done) begin
              state_q <= SeqIdle;
            end
          end
          default: state_q <= SeqIdle;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      cmd_q <= next_cmd;
    end
  end

  // The files register the read address, so the address of the next cycle's
  // micro-op is sent a cycle ahead. Each candidate is formed from flops or
  // from one command port, and the late port choice, accept and step pick one
  // of them.
  for (genvar p = 0; p < NumLanes; p++) begin : g_port_read
    always_comb begin
      first_col[p] = cmd[p].x_col[0];
      if (!(cmd[p].op inside {VecScale, VecLoad, VecRead})) begin
        first_col[p] = '0;
        for (int c = VecCols - 1; c >= 0; c--) begin
          if (cmd[p].mask[c]) begin
            first_col[p] = VecColWidth'(c);
          end
        end
      end
    end

    assign port_read[p] = read_address(
        cmd[p].op, cmd[p].x_col, cmd[p].y_col, cmd[p].ext, cmd[p].chunk, first_col[p], '0
    );
  end

  assign stepped_read = read_address(
      cmd_q.op, cmd_q.x_col, cmd_q.y_col, cmd_q.ext, cmd_q.chunk, list_q[item_step], pair_step
  );
  assign held_read = read_address(
      cmd_q.op, cmd_q.x_col, cmd_q.y_col, cmd_q.ext, cmd_q.chunk, col, pair_q
  );
  assign next_read = accept ? port_read[take_port] : step ? stepped_read : held_read;
  assign next_v_col = next_read.v_col;
  assign next_v_pair = next_read.v_pair;
  assign next_z_col = next_read.z_col;
  assign next_z_pair = next_read.z_pair;

  // micro-op fields
  assign col = list_q[item_q];
  assign elem = {pair_q, 1'b0};

  always_comb begin
    lane_ctl = '0;
    meta = '0;
    src_a = SrcAEntry;
    src_b = SrcBV;
    src_c = SrcCZero;
    scalar = cmd_q.scalar[col];
    data[0] = cmd_q.data[{pair_q[1:0], 1'b0}];
    data[1] = cmd_q.data[{pair_q[1:0], 1'b1}];

    meta.op = cmd_q.op;
    meta.port = port_q;
    meta.col = col;
    meta.elem = elem;
    meta.tag = col;
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_ctl[lane].tag   = col;
      lane_ctl[lane].shift = cmd_q.shift[col];
    end

    case (cmd_q.op)
      VecMatvec: begin
        meta.last = pair_q == LastPair;
        meta.final_op = meta.last && row_q == LastRow && item_q == last_item_q;
        meta.elem = row_q;
        for (int lane = 0; lane < NumLanes; lane++) begin
          lane_ctl[lane].accumulate = 1'b1;
          lane_ctl[lane].first = pair_q == '0;
          lane_ctl[lane].shift = VecShiftWidth'(MatvecShift);
        end
      end
      VecDot: begin
        src_a = cmd_q.x_in_z[col] ? SrcAZ : SrcAV;
        src_b = cmd_q.ext ? SrcBData : SrcBZ;
        meta.last = pair_q == pair_last;
        meta.final_op = meta.last && item_q == last_item_q;
        for (int lane = 0; lane < NumLanes; lane++) begin
          lane_ctl[lane].conj = 1'b1;
          lane_ctl[lane].accumulate = 1'b1;
          lane_ctl[lane].first = pair_q == '0;
          lane_ctl[lane].shift = VecShiftWidth'(DotShift);
        end
      end
      VecAxpy: begin
        src_a = SrcAScalar;
        src_c = SrcCZ;
        meta.col = cmd_q.y_col[col];
        meta.last = 1'b1;
        meta.final_op = pair_q == LastPair && item_q == last_item_q;
      end
      VecScale: begin
        src_a = SrcAZ;
        src_b = SrcBScalarRe;
        scalar = cmd_q.scalar[0];
        meta.last = 1'b1;
        meta.final_op = pair_q == LastPair;
        for (int lane = 0; lane < NumLanes; lane++) begin
          lane_ctl[lane].shift = cmd_q.shift[0];
        end
      end
      VecXmq: begin
        src_a = SrcAScalar;
        src_c = SrcCData;
        meta.tag = pair_q[TagWidth-1:0];
        meta.last = item_q == last_item_q;
        meta.final_op = meta.last && pair_q == LastChunkPair;
        for (int lane = 0; lane < NumLanes; lane++) begin
          lane_ctl[lane].accumulate = 1'b1;
          lane_ctl[lane].first = item_q == '0;
          lane_ctl[lane].tag = pair_q[TagWidth-1:0];
          lane_ctl[lane].shift = cmd_q.shift[0];
        end
      end
      default: ;
    endcase

    meta.valid = issue && !idle_slot;
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_ctl[lane].valid = issue && !idle_slot;
    end
  end

  // load and read
  assign load_to_z  = cmd_q.to_z;
  assign load_col   = cmd_q.x_col[0];
  assign load_group = cmd_q.chunk;
  for (genvar k = 0; k < GroupLen; k++) begin : g_load
    assign load_data[k] = cmd_q.data[k];
  end
  assign renorm_en = state_q == SeqRenorm;

  // seen by the checker
  assign matvec_active = state_q != SeqIdle && cmd_q.op == VecMatvec;

endmodule
