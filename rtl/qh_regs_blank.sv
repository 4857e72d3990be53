module qh_regs_blank
  import qh_pkg::*;
  import qh_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // register writes
    input logic             wen,
    input reg_word_t        ap_word,
    input logic      [31:0] ap_data,

    // register reads
    input  reg_word_t        rd_word,
    output logic             rd_hit,
    output logic      [31:0] rd_data,

    // live values for the detectors and the schedule
    output blank_cfg_t  cfg,
    output snap_count_t limit
);

  blank_control_t written;
  blank_control_t control;
  logic           unused_reserved;

  assign written = ap_data;
  assign unused_reserved = ^{written.reserved_high, written.reserved_middle, written.reserved_low};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg.enable    <= BlankControlReset.enable;
      cfg.threshold <= BlankControlReset.threshold;
      cfg.shift     <= BlankControlReset.shift;
      cfg.hold      <= BlankControlReset.hold;
      cfg.run_limit <= BlankRunWidth'(BlankRunReset);
      cfg.floor     <= '0;
      limit         <= SnapCountWidth'(BlankLimitReset);
    end else if (wen) begin
      unique case (ap_word)
        WordBlankControl: begin
          cfg.enable    <= written.enable;
          cfg.threshold <= written.threshold;
          cfg.shift     <= written.shift;
          cfg.hold      <= written.hold;
        end
        WordBlankRun: cfg.run_limit <= ap_data[BlankRunWidth-1:0];
        WordBlankFloor: cfg.floor <= ap_data[PowerWidth-1:0];
        WordBlankLimit: limit <= ap_data[SnapCountWidth-1:0];
        default: ;
      endcase
    end
  end

  // unlisted bits read zero
  always_comb begin
    control           = '0;
    control.enable    = cfg.enable;
    control.threshold = cfg.threshold;
    control.shift     = cfg.shift;
    control.hold      = cfg.hold;
  end

  always_comb begin
    rd_hit  = 1'b1;
    rd_data = '0;
    unique case (rd_word)
      WordBlankControl: rd_data = control;
      WordBlankRun: rd_data = 32'(cfg.run_limit);
      WordBlankFloor: rd_data = 32'(cfg.floor);
      WordBlankLimit: rd_data = 32'(limit);
      default: rd_hit = 1'b0;
    endcase
  end

endmodule
