module qh_regs_control
  import qh_pkg::*;
  import qh_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // host control
    input  logic                       s_axil_awvalid,
    output logic                       s_axil_awready,
    input  logic [  AxilAddrWidth-1:0] s_axil_awaddr,
    input  logic [                2:0] s_axil_awprot,
    input  logic                       s_axil_wvalid,
    output logic                       s_axil_wready,
    input  logic [  AxilDataWidth-1:0] s_axil_wdata,
    input  logic [AxilDataWidth/8-1:0] s_axil_wstrb,
    output logic                       s_axil_bvalid,
    input  logic                       s_axil_bready,
    output logic [                1:0] s_axil_bresp,
    input  logic                       s_axil_arvalid,
    output logic                       s_axil_arready,
    input  logic [  AxilAddrWidth-1:0] s_axil_araddr,
    input  logic [                2:0] s_axil_arprot,
    output logic                       s_axil_rvalid,
    input  logic                       s_axil_rready,
    output logic [  AxilDataWidth-1:0] s_axil_rdata,
    output logic [                1:0] s_axil_rresp,

    output logic irq,

    qh_ingest_csr_if.regs ingest_csr,
    qh_bf_csr_if.regs     bf_csr,
    qh_wstore_csr_if.regs wstore_csr,
    qh_sched_csr_if.regs  sched_csr,
    qh_solver_csr_if.regs solver_csr,
    qh_dma_csr_if.regs    dma_csr,
    qh_blank_csr_if.regs  blank_csr,
    qh_hostrd_if.regs     wstore_rd,
    qh_hostrd_if.regs     qstore_rd,

    // solve results and their statistics copies, held in banks
    input  slot_result_t [     NumSlots-1:0] slot_result,
    output logic                             stats_capture,
    output logic         [BankSlotWidth-1:0] stats_bank_slot,
    output logic         [              1:0] stats_part,
    input  logic         [ AxiDataWidth-1:0] result_data    [ResultBanks]
);

  typedef enum logic [1:0] {
    RegionRegs,
    RegionWstore,
    RegionQstore,
    RegionNone
  } region_e;

  typedef enum logic [1:0] {
    SrcLocal,
    SrcClip,
    SrcSlotStatus
  } read_src_e;

  localparam logic [AxilAddrWidth-1:0] WstoreBase = 20'h40000;
  localparam int unsigned TableRespDelay = 2;

  // decoded from address bits 19:8
  function automatic region_e region_of(logic [11:0] page);
    if (page[11:4] == 8'h00) return RegionRegs;
    if (page[11:10] == 2'b01) return RegionWstore;
    if (page[11:8] == 4'h8) return RegionWstore;
    if (page[11:2] == 10'h240) return RegionWstore;
    if (page == 12'h904) return RegionWstore;
    if (page[11:6] == 6'h28) return RegionQstore;
    return RegionNone;
  endfunction

  function automatic logic word_writable(reg_word_t word);
    unique case (word[9:5])
      GroupClipCount: return 1'b1;
      GroupCounter: return 32'(word[4:0]) < NumCounters;
      GroupSlotStatus, GroupSlotResult: return 1'b0;
      default: begin
        case (word)
          WordControl, WordNint, WordClipLimit, WordStaleLimit: return 1'b1;
          WordIrqStatus, WordIrqEnable, WordStaleSlots: return 1'b1;
          WordSolverColumns, WordSolverMaxIter, WordSolverTolerance: return 1'b1;
          WordSolverCollapse, WordSolverAlpha: return 1'b1;
          WordBlankControl, WordBlankRun, WordBlankFloor, WordBlankLimit: return 1'b1;
          WordTableWrite, WordTableCommit, WordTableStatus, WordTableReadSelect: return 1'b1;
          WordRingBaseLo, WordRingBaseHi, WordRingSize, WordRingTail, WordRingControl: return 1'b1;
          WordExportBaseLo, WordExportBaseHi, WordExportEnable, WordExportPeriod: return 1'b1;
          WordAwTimeout, WordStatsBaseLo, WordStatsBaseHi, WordStatsPeriod: return 1'b1;
          default: return 1'b0;
        endcase
      end
    endcase
  endfunction

  function automatic logic nint_legal(logic [NintWidth-1:0] value);
    return value >= NintWidth'(NintMin) && value <= NintWidth'(NintMax) && value[4:0] == 5'd0;
  endfunction

  // bus slave
  logic                       wr_valid;
  logic [  AxilAddrWidth-1:0] wr_addr;
  logic [  AxilDataWidth-1:0] wr_data;
  logic [AxilDataWidth/8-1:0] wr_strb;
  logic                       wr_done;
  logic                       wr_error;
  logic                       rd_valid;
  logic [  AxilAddrWidth-1:0] rd_addr;
  logic                       rd_done;
  logic                       rd_error;
  logic [  AxilDataWidth-1:0] rd_data;

  qh_regs_axil u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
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

  // protection and byte-offset bits carry no meaning here
  logic unused_bits;
  assign unused_bits = ^{s_axil_awprot, s_axil_arprot, wr_addr[1:0]};

  // write decode
  reg_word_t        wr_word;
  logic             wr_reject;
  logic             ring_refuse;
  logic             ap_valid;
  logic             ap_error;
  reg_word_t        ap_word;
  logic      [31:0] ap_data;
  logic             wen;

  assign wr_word = wr_addr[11:2];

  always_comb begin
    wr_reject = 1'b0;
    if (region_of(wr_addr[19:8]) != RegionRegs) begin
      wr_reject = 1'b1;
    end else if (wr_strb != '1) begin
      wr_reject = 1'b1;
    end else if (!word_writable(wr_word)) begin
      wr_reject = 1'b1;
    end else if (wr_word == WordNint && !nint_legal(wr_data[NintWidth-1:0])) begin
      wr_reject = 1'b1;
    end else if (wr_word == WordSolverColumns &&
                 (wr_data[RankWidth-1:0] == '0 || wr_data[RankWidth-1:0] > RankWidth'(MaxRank))) begin
      wr_reject = 1'b1;
    end else if (ring_refuse) begin
      wr_reject = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ap_valid <= 1'b0;
      ap_error <= 1'b0;
    end else begin
      ap_valid <= wr_valid;
      ap_error <= wr_reject;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      ap_word <= wr_word;
      ap_data <= wr_data;
    end
  end

  assign wen = ap_valid && !ap_error;

  // table writes answer late so a status read after the response sees a reject
  logic [TableRespDelay-1:0] table_resp;
  logic                      ap_table;

  assign ap_table = wen && ap_word == WordTableWrite;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_resp <= '0;
    end else begin
      table_resp <= {table_resp[TableRespDelay-2:0], ap_table};
    end
  end

  assign wr_done  = (ap_valid && !ap_table) || table_resp[TableRespDelay-1];
  assign wr_error = ap_valid && ap_error;

  // schedule and solver settings
  logic              enable;
  nint_t             n_int;
  snap_count_t       clip_limit;
  logic        [3:0] stale_limit;
  solver_cfg_t       solver_cfg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable               <= 1'b0;
      n_int                <= NintWidth'(NintReset);
      clip_limit           <= SnapCountWidth'(ClipLimitReset);
      stale_limit          <= '0;
      solver_cfg.columns   <= RankWidth'(ColumnsReset);
      solver_cfg.max_iter  <= 8'(MaxIterReset);
      solver_cfg.tolerance <= '0;
      solver_cfg.collapse  <= '0;
      solver_cfg.alpha     <= '0;
    end else if (wen) begin
      unique case (ap_word)
        WordControl: enable <= ap_data[0];
        WordNint: n_int <= ap_data[NintWidth-1:0];
        WordClipLimit: clip_limit <= ap_data[SnapCountWidth-1:0];
        WordStaleLimit: stale_limit <= ap_data[3:0];
        WordSolverColumns: solver_cfg.columns <= ap_data[RankWidth-1:0];
        WordSolverMaxIter: solver_cfg.max_iter <= ap_data[7:0];
        WordSolverTolerance: solver_cfg.tolerance <= ap_data[15:0];
        WordSolverCollapse: solver_cfg.collapse <= ap_data[15:0];
        WordSolverAlpha: solver_cfg.alpha <= ap_data[15:0];
        default: ;
      endcase
    end
  end

  // pulse blanking
  snap_count_t        blank_limit;
  logic               blank_rd_hit;
  logic        [31:0] blank_rd_data;

  qh_regs_blank u_blank (
      .clk    (clk),
      .rst_n  (rst_n),
      .wen    (wen),
      .ap_word(ap_word),
      .ap_data(ap_data),
      .rd_word(rd_addr[11:2]),
      .rd_hit (blank_rd_hit),
      .rd_data(blank_rd_data),
      .cfg    (blank_csr.cfg),
      .limit  (blank_limit)
  );

  assign sched_csr.enable      = enable;
  assign sched_csr.n_int       = n_int;
  assign sched_csr.clip_limit  = clip_limit;
  assign sched_csr.blank_limit = blank_limit;
  assign sched_csr.stale_limit = stale_limit;
  assign sched_csr.solver_cfg  = solver_cfg;

  // slot table
  channel_t table_channel;
  slot_t    table_slot;
  logic     table_map;
  channel_t table_rd_channel;
  logic     table_rd_shadow;
  logic     table_reject;
  logic     table_wr;
  logic     table_commit;
  logic     table_write_next;
  logic     table_commit_next;

  // The table strobes are decoded a stage early and registered, so they reach the table in the
  // cycle of wen, like every other register, and the boundary that copies the shadow sees them.
  assign table_write_next  = wr_valid && !wr_reject && wr_word == WordTableWrite;
  assign table_commit_next = wr_valid && !wr_reject && wr_word == WordTableCommit && wr_data[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_channel    <= '0;
      table_slot       <= '0;
      table_map        <= 1'b0;
      table_rd_channel <= '0;
      table_rd_shadow  <= 1'b0;
      table_wr         <= 1'b0;
      table_commit     <= 1'b0;
    end else begin
      if (table_write_next) begin
        table_channel <= wr_data[7:0];
        table_slot    <= wr_data[12:8];
        table_map     <= wr_data[16];
      end
      if (wen && ap_word == WordTableReadSelect) begin
        table_rd_channel <= ap_data[7:0];
        table_rd_shadow  <= ap_data[16];
      end
      table_wr     <= table_write_next;
      table_commit <= table_commit_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_reject <= 1'b0;
    end else if (ingest_csr.tbl_reject) begin
      table_reject <= 1'b1;
    end else if (wen && ap_word == WordTableStatus && ap_data[1]) begin
      table_reject <= 1'b0;
    end
  end

  assign ingest_csr.tbl_wr           = rst_n && table_wr;
  assign ingest_csr.tbl_commit       = rst_n && table_commit;
  assign ingest_csr.tbl_wr_channel   = table_channel;
  assign ingest_csr.tbl_wr_slot      = table_slot;
  assign ingest_csr.tbl_wr_map       = table_map;
  assign ingest_csr.tbl_rd_channel   = table_rd_channel;
  assign ingest_csr.tbl_rd_shadow    = table_rd_shadow;

  // clip counters live in ingest
  assign ingest_csr.clip_rd_index    = rd_addr[6:2];
  assign ingest_csr.clip_clear       = wen && ap_word[9:5] == GroupClipCount;
  assign ingest_csr.clip_clear_index = ap_word[4:0];

  // descriptor ring and export
  logic [ 31:4] ring_base_lo;
  logic [  7:0] ring_base_hi;
  logic [ 15:0] ring_size;
  logic [ 15:0] ring_tail;
  logic         ring_enable;
  logic         ring_error_flag;
  logic [31:13] export_base_lo;
  logic [  7:0] export_base_hi;
  logic [ 31:0] export_enable;
  logic [  7:0] export_period;
  logic [ 15:0] aw_timeout;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_base_lo   <= '0;
      ring_base_hi   <= '0;
      ring_size      <= '0;
      ring_tail      <= '0;
      ring_enable    <= 1'b0;
      export_base_lo <= '0;
      export_base_hi <= '0;
      export_enable  <= '0;
      export_period  <= '0;
      aw_timeout     <= 16'(AwTimeoutReset);
    end else if (wen) begin
      unique case (ap_word)
        WordRingBaseLo: ring_base_lo <= ap_data[31:4];
        WordRingBaseHi: ring_base_hi <= ap_data[7:0];
        WordRingSize: ring_size <= ap_data[15:0];
        WordRingTail: ring_tail <= ap_data[15:0];
        WordRingControl: ring_enable <= ap_data[0];
        WordExportBaseLo: export_base_lo <= ap_data[31:13];
        WordExportBaseHi: export_base_hi <= ap_data[7:0];
        WordExportEnable: export_enable <= ap_data;
        WordExportPeriod: export_period <= ap_data[7:0];
        WordAwTimeout: aw_timeout <= ap_data[15:0];
        default: ;
      endcase
    end
  end

  // ring settings that would break a running ring
  // The checks see RING_HEAD and BUSY a cycle before the write lands. Writes land at least four cycles
  // apart, so the head cleared by an enable and a read started just before a disable are already seen.
  logic [15:0] ring_value;
  logic        ring_value_queued;

  assign ring_value = wr_data[15:0];
  assign ring_value_queued = ring_tail >= dma_csr.ring_head ?
      ring_value >= dma_csr.ring_head && ring_value < ring_tail :
      ring_value >= dma_csr.ring_head || ring_value < ring_tail;

  always_comb begin
    ring_refuse = 1'b0;
    unique case (wr_word)
      WordRingBaseLo, WordRingBaseHi, WordRingSize: ring_refuse = ring_enable;
      WordRingTail: ring_refuse = ring_enable && (ring_value >= ring_size || ring_value_queued);
      WordRingControl:
      ring_refuse = wr_data[0] && !ring_enable &&
          (dma_csr.ring_busy || ring_size < 16'd2 || ring_tail >= ring_size);
      default: ;
    endcase
  end

  assign dma_csr.ring_enable   = ring_enable;
  assign dma_csr.ring_base     = {ring_base_hi, ring_base_lo, 4'h0};
  assign dma_csr.ring_size     = ring_size;
  assign dma_csr.ring_tail     = ring_tail;
  assign dma_csr.export_base   = {export_base_hi, export_base_lo, 13'h0000};
  assign dma_csr.export_enable = export_enable;
  assign dma_csr.export_period = export_period;
  assign dma_csr.aw_timeout    = aw_timeout;

  // every slot's export count restarts with the new period
  logic export_period_written;

  always_ff @(posedge clk) begin
    if (!rst_n) export_period_written <= 1'b0;
    else export_period_written <= wen && ap_word == WordExportPeriod;
  end

  assign dma_csr.export_period_written = export_period_written;

  // statistics records, their copies and the read index
  logic  [           31:12] stats_base_lo;
  logic  [             7:0] stats_base_hi;
  logic  [            15:0] stats_period;
  logic  [             3:0] stats_pair;
  slot_t                    stats_slot;
  logic  [AxiDataWidth-1:0] stats_counter_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stats_base_lo <= '0;
      stats_base_hi <= '0;
      stats_period  <= '0;
    end else if (wen) begin
      unique case (ap_word)
        WordStatsBaseLo: stats_base_lo <= ap_data[31:12];
        WordStatsBaseHi: stats_base_hi <= ap_data[7:0];
        WordStatsPeriod: stats_period <= ap_data[15:0];
        default: ;
      endcase
    end
  end

  assign dma_csr.stats_base = {stats_base_hi, stats_base_lo, 12'h000};

  // events, counters and interrupts
  logic [CountWidth-1:0] counter_value  [NumCounters];
  logic [   NumIrqs-1:0] irq_status;
  logic [   NumIrqs-1:0] irq_enable;
  logic [  NumSlots-1:0] stale_slots;
  logic                  ring_error_q;
  logic                  window_timeout;

  qh_regs_events u_events (
      .clk             (clk),
      .rst_n           (rst_n),
      .frame_err       (ingest_csr.frame_err),
      .frame_err_kind  (ingest_csr.frame_err_kind),
      .acm_overrun     (ingest_csr.acm_overrun),
      .drop            (bf_csr.drop),
      .aborted         (bf_csr.aborted),
      .sent            (bf_csr.sent),
      .commit_applied  (wstore_csr.commit_applied),
      .commit_discarded(wstore_csr.commit_discarded),
      .group_done      (wstore_csr.group_done),
      .outcome_valid   (sched_csr.outcome_valid),
      .outcome         (sched_csr.outcome),
      .stale           (sched_csr.stale),
      .stale_slot      (sched_csr.stale_slot),
      .solve_done      (solver_csr.solve_done),
      .sat_count       (solver_csr.sat_count),
      .export_done     (dma_csr.export_done),
      .export_skipped  (dma_csr.export_skipped),
      .export_truncated(dma_csr.export_truncated),
      .write_error     (dma_csr.write_error),
      .ring_error      (dma_csr.ring_error),
      .stats_done      (dma_csr.stats_done),
      .stats_skipped   (dma_csr.stats_skipped),
      .window_timeout  (window_timeout),
      .blanked         (blank_csr.blanked),
      .reseed          (blank_csr.reseed),
      .wen             (wen),
      .ap_word         (ap_word),
      .ap_data         (ap_data),
      .stats_capture   (stats_capture),
      .stats_pair      (stats_pair),
      .stats_data      (stats_counter_data),
      .counter_value   (counter_value),
      .irq_status      (irq_status),
      .irq_enable      (irq_enable),
      .stale_slots     (stale_slots),
      .ring_error_q    (ring_error_q),
      .irq             (irq)
  );

  // statistics record: period, capture and the beat read
  qh_regs_record u_record (
      .clk           (clk),
      .rst_n         (rst_n),
      .period        (stats_period),
      .period_written(wen && ap_word == WordStatsPeriod),
      .boundary      (ingest_csr.boundary),
      .busy          (dma_csr.stats_busy),
      .due           (dma_csr.stats_due),
      .capture       (stats_capture),
      .rd_beat       (dma_csr.stats_rd_beat),
      .rd_data       (dma_csr.stats_rd_data),
      .pair          (stats_pair),
      .slot          (stats_slot),
      .part          (stats_part),
      .counter_data  (stats_counter_data),
      .clip_data     (ingest_csr.stats_clip_data),
      .result_data   (result_data),
      .status_word   (sched_csr.stats_status),
      .spectrum      (sched_csr.stats_spectrum)
  );

  assign ingest_csr.stats_capture   = stats_capture;
  assign ingest_csr.stats_clip_pair = stats_pair;
  assign sched_csr.stats_capture    = stats_capture;
  assign sched_csr.stats_slot       = stats_slot;
  assign stats_bank_slot            = stats_slot[BankSlotWidth-1:0];

  // ring error stays until the ring is enabled again
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_error_flag <= 1'b0;
    end else if (ring_error_q) begin
      ring_error_flag <= 1'b1;
    end else if (wen && ap_word == WordRingControl && ap_data[0] && !ring_enable) begin
      ring_error_flag <= 1'b0;
    end
  end

  // slot status comes from sched, indexed by the held read address
  assign sched_csr.status_slot = rd_addr[6:2];

  // read stage 1: local registers
  reg_word_t        rd_word;
  region_e          rd_region;
  logic      [31:0] local_data;
  logic             local_hit;
  read_src_e        local_src;

  assign rd_word   = rd_addr[11:2];
  assign rd_region = region_of(rd_addr[19:8]);

  always_comb begin
    local_data = '0;
    local_hit  = 1'b1;
    local_src  = SrcLocal;
    unique case (rd_word[9:5])
      GroupClipCount:  local_src = SrcClip;
      GroupCounter: begin
        if (32'(rd_word[4:0]) < NumCounters) begin
          local_data = counter_value[rd_word[4:0]];
        end else begin
          local_hit = 1'b0;
        end
      end
      GroupSlotStatus: local_src = SrcSlotStatus;
      GroupSlotResult: local_data = slot_result_word(slot_result[rd_word[4:0]]);
      default: begin
        case (rd_word)
          WordId: local_data = IdValue;
          WordVersion: local_data = VersionValue;
          WordControl: local_data = 32'(enable);
          WordStatus:
          local_data = 32'({dma_csr.ring_busy, ingest_csr.tbl_pending, sched_csr.solver_busy});
          WordNint: local_data = 32'(n_int);
          WordClipLimit: local_data = 32'(clip_limit);
          WordStaleLimit: local_data = 32'(stale_limit);
          WordIrqStatus: local_data = 32'(irq_status);
          WordIrqEnable: local_data = 32'(irq_enable);
          WordStaleSlots: local_data = stale_slots;
          WordSolverColumns: local_data = 32'(solver_cfg.columns);
          WordSolverMaxIter: local_data = 32'(solver_cfg.max_iter);
          WordSolverTolerance: local_data = 32'(solver_cfg.tolerance);
          WordSolverCollapse: local_data = 32'(solver_cfg.collapse);
          WordSolverAlpha: local_data = 32'(solver_cfg.alpha);
          WordTableWrite: local_data = {15'd0, table_map, 3'd0, table_slot, table_channel};
          WordTableCommit: local_data = '0;
          WordTableStatus: local_data = 32'({table_reject, ingest_csr.tbl_pending});
          WordTableReadSelect: local_data = {15'd0, table_rd_shadow, 8'd0, table_rd_channel};
          WordTableRead: local_data = {23'd0, ingest_csr.tbl_rd_map, 3'd0, ingest_csr.tbl_rd_slot};
          WordRingBaseLo: local_data = {ring_base_lo, 4'h0};
          WordRingBaseHi: local_data = 32'(ring_base_hi);
          WordRingSize: local_data = 32'(ring_size);
          WordRingTail: local_data = 32'(ring_tail);
          WordRingHead: local_data = 32'(dma_csr.ring_head);
          WordRingControl: local_data = 32'(ring_enable);
          WordRingStatus: local_data = 32'({ring_error_flag, dma_csr.ring_busy});
          WordExportBaseLo: local_data = {export_base_lo, 13'h0000};
          WordExportBaseHi: local_data = 32'(export_base_hi);
          WordExportEnable: local_data = export_enable;
          WordExportPeriod: local_data = 32'(export_period);
          WordAwTimeout: local_data = 32'(aw_timeout);
          WordStatsBaseLo: local_data = {stats_base_lo, 12'h000};
          WordStatsBaseHi: local_data = 32'(stats_base_hi);
          WordStatsPeriod: local_data = 32'(stats_period);
          default: begin
            local_hit  = blank_rd_hit;
            local_data = blank_rd_data;
          end
        endcase
      end
    endcase
  end

  // read stages 2 and 3
  logic             rd1_valid;
  logic             rd1_error;
  logic      [31:0] rd1_data;
  read_src_e        rd1_src;
  logic             rd2_valid;
  logic             rd2_error;
  logic      [31:0] rd2_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd1_valid <= 1'b0;
      rd2_valid <= 1'b0;
    end else begin
      rd1_valid <= rd_valid && (rd_region == RegionRegs || rd_region == RegionNone);
      rd2_valid <= rd1_valid;
    end
  end

  always_ff @(posedge clk) begin
    rd1_error <= rd_region == RegionNone || !local_hit;
    rd1_data  <= local_data;
    rd1_src   <= local_src;
    rd2_error <= rd1_error;
    // clip count and slot status come one cycle after their index, so they
    // are sampled in the same cycle as the local registers
    unique case (rd1_src)
      SrcClip: rd2_data <= 32'(ingest_csr.clip_rd_count);
      SrcSlotStatus: rd2_data <= sched_csr.status_word;
      default: rd2_data <= rd1_data;
    endcase
  end

  // memory windows
  logic wstore_req;
  logic qstore_req;

  assign wstore_rd.req = rst_n && wstore_req;
  assign qstore_rd.req = rst_n && qstore_req;
  logic wstore_wait;
  logic qstore_wait;
  logic [wstore_rd.AddrWidth+1:0] wstore_offset;
  logic unused_offset;

  assign wstore_offset = (wstore_rd.AddrWidth + 2)'(rd_addr - WstoreBase);
  assign unused_offset = ^wstore_offset[1:0];

  // host reads of the windows and their wait limit
  localparam int unsigned WindowTimerEnd = WindowWaitLimit + 2;

  logic                        wstore_start;
  logic                        qstore_start;
  logic                        wstore_open;
  logic                        qstore_open;
  logic                        wstore_held;
  logic                        qstore_held;
  logic                        wstore_issue;
  logic                        qstore_issue;
  logic                        wstore_answer;
  logic                        qstore_answer;
  logic [WindowTimerWidth-1:0] window_timer;
  logic                        window_expired;

  assign wstore_start = rd_valid && rd_region == RegionWstore;
  assign qstore_start = rd_valid && rd_region == RegionQstore;

  // A read of a memory that still owes the answer to a timed-out read is held until that
  // answer has arrived, so the late answer is never taken for the new read.
  assign wstore_issue = (wstore_start || (wstore_held && !window_expired)) && !wstore_wait;
  assign qstore_issue = (qstore_start || (qstore_held && !window_expired)) && !qstore_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wstore_req <= 1'b0;
      qstore_req <= 1'b0;
      wstore_rd.addr <= '0;
      qstore_rd.addr <= '0;
      wstore_wait <= 1'b0;
      qstore_wait <= 1'b0;
    end else begin
      wstore_req <= wstore_issue;
      qstore_req <= qstore_issue;
      if (wstore_issue) begin
        wstore_rd.addr <= wstore_offset[wstore_rd.AddrWidth+1:2];
        wstore_wait    <= 1'b1;
      end else if (wstore_rd.rvalid) begin
        wstore_wait <= 1'b0;
      end
      if (qstore_issue) begin
        qstore_rd.addr <= rd_addr[qstore_rd.AddrWidth+1:2];
        qstore_wait    <= 1'b1;
      end else if (qstore_rd.rvalid) begin
        qstore_wait <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wstore_open <= 1'b0;
      qstore_open <= 1'b0;
      wstore_held <= 1'b0;
      qstore_held <= 1'b0;
    end else begin
      if (wstore_start) begin
        wstore_open <= 1'b1;
        wstore_held <= wstore_wait;
      end else begin
        if (wstore_answer || window_timeout) wstore_open <= 1'b0;
        if (wstore_issue || window_timeout) wstore_held <= 1'b0;
      end
      if (qstore_start) begin
        qstore_open <= 1'b1;
        qstore_held <= qstore_wait;
      end else begin
        if (qstore_answer || window_timeout) qstore_open <= 1'b0;
        if (qstore_issue || window_timeout) qstore_held <= 1'b0;
      end
    end
  end

  // The timer reads 0 three cycles before the earliest answer and its compare is registered, so
  // the timeout falls in the cycle in which an answer after WindowWaitLimit cycles would arrive.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_timer   <= '0;
      window_expired <= 1'b0;
    end else begin
      if (wstore_start || qstore_start) begin
        window_timer <= '0;
      end else if (wstore_open || qstore_open) begin
        window_timer <= window_timer + 1'b1;
      end
      window_expired <= (wstore_open || qstore_open) &&
          window_timer == WindowTimerWidth'(WindowTimerEnd);
    end
  end

  assign window_timeout = window_expired && (wstore_open || qstore_open);
  assign wstore_answer  = wstore_open && !wstore_held && wstore_rd.rvalid;
  assign qstore_answer  = qstore_open && !qstore_held && qstore_rd.rvalid;

  // read return
  always_comb begin
    rd_done  = rd2_valid;
    rd_error = rd2_error;
    rd_data  = rd2_data;
    if (window_timeout) begin
      rd_done  = 1'b1;
      rd_error = 1'b1;
    end else if (wstore_answer) begin
      rd_done  = 1'b1;
      rd_error = 1'b0;
      rd_data  = wstore_rd.rdata;
    end else if (qstore_answer) begin
      rd_done  = 1'b1;
      rd_error = 1'b0;
      rd_data  = qstore_rd.rdata;
    end
  end

endmodule
