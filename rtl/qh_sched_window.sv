module qh_sched_window
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // settings
    input logic  enable,
    input nint_t n_int,

    // spectrum boundary and the remaps that take effect at it
    input logic                boundary,
    input logic [NumSlots-1:0] remap,

    // marks carried to the acm
    input logic                handover,
    input logic [NumSlots-1:0] carried_start,
    input logic [NumSlots-1:0] carried_close,

    // a close was taken for a slot
    input logic  close_taken,
    input slot_t close_slot,

    // pending marks
    output logic [NumSlots-1:0] start_pending,
    output logic [NumSlots-1:0] close_pending,
    output logic [NumSlots-1:0] start_new,
    output logic [NumSlots-1:0] close_new,

    // window state per slot
    output logic [NumSlots-1:0] window_open,
    output logic [NumSlots-1:0] window_short,
    output logic [NumSlots-1:0] closing_short,

    // schedule restarted at this boundary
    output logic restart,

    // spectrum that began at the latest boundary, counted from the restart
    output logic [31:0] spectrum
);

  localparam int unsigned PeriodWidth = NintWidth - $clog2(NumSlots) - 1;

  typedef logic [PeriodWidth-1:0] period_t;

  logic                   enable_q;
  logic                   restart_request;
  logic                   running;
  nint_t                  n_int_active;
  period_t                period_last;
  period_t                period_first;
  period_t                left;
  slot_t                  position_slot;
  slot_t                  target;
  logic                   advance;
  logic                   issue_start;
  logic                   issue_close;
  logic    [NumSlots-1:0] set_start;
  logic    [NumSlots-1:0] set_close;
  logic    [NumSlots-1:0] clear_start;
  logic    [NumSlots-1:0] clear_close;
  logic    [NumSlots-1:0] discard;
  logic    [NumSlots-1:0] window_remap;

  // restart at the first boundary after enable rises or n_int changes
  assign restart = boundary && enable && (restart_request || !enable_q || n_int != n_int_active);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q        <= 1'b0;
      restart_request <= 1'b0;
      running         <= 1'b0;
      n_int_active    <= '0;
      period_last     <= '0;
    end else begin
      enable_q <= enable;
      if (restart) begin
        restart_request <= 1'b0;
      end else if (enable && !enable_q) begin
        restart_request <= 1'b1;
      end
      if (!enable) begin
        running <= 1'b0;
      end else if (restart) begin
        running <= 1'b1;
      end
      if (restart) begin
        n_int_active <= n_int;
        period_last  <= period_first;
      end
    end
  end

  // P - 1 from N_int without a divide, since N_int is a multiple of 32
  assign period_first = PeriodWidth'(n_int[NintWidth-1:$clog2(NumSlots)] - 1'b1);

  // schedule position: the spectrum that began at the latest boundary
  assign target = position_slot + 1'b1;
  // running falls a cycle after enable, and a boundary in that cycle must not set marks
  assign advance = boundary && running && enable && !restart;
  assign issue_start = advance && left == '0;
  assign issue_close = advance && left == PeriodWidth'(1) && window_open[target];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left          <= '0;
      position_slot <= '0;
    end else if (restart) begin
      left          <= period_first;
      position_slot <= '0;
    end else if (advance) begin
      if (left == '0) begin
        left          <= period_last;
        position_slot <= target;
      end else begin
        left <= left - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spectrum <= '0;
    end else if (restart) begin
      spectrum <= '0;
    end else if (advance) begin
      spectrum <= spectrum + 32'd1;
    end
  end

  // pending marks; a mark set in the cycle of a hand-over stays set
  always_comb begin
    set_start = '0;
    set_close = '0;
    if (restart) begin
      set_start[0] = 1'b1;
    end
    if (issue_start) begin
      set_start[target] = 1'b1;
    end
    if (issue_close) begin
      set_close[target] = 1'b1;
    end
    clear_start = (handover ? carried_start : '0) | discard;
    clear_close = handover ? carried_close : '0;
  end

  // Show the marks set at the latest boundary beside the pending ones, because
  // a hand-over in that cycle may carry the same bit and ingest must keep it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_pending <= '0;
      close_pending <= '0;
      start_new     <= '0;
      close_new     <= '0;
    end else begin
      start_pending <= (start_pending & ~clear_start) | set_start;
      close_pending <= (close_pending & ~clear_close) | set_close;
      start_new     <= set_start;
      close_new     <= set_close;
    end
  end

  // window tracking
  // A remap at the boundary of a window's first spectrum leaves it whole,
  // and one at any later boundary up to that of its last spectrum makes it
  // short. A restart drops every open window without a close.
  // A remap after the close mark and before the close is taken also makes
  // the closing window short. The generation compare at the close misses a
  // multiple of 256 remaps, so it cannot be relied on for this.
  logic [NumSlots-1:0] close_clear;
  logic [NumSlots-1:0] closing_set;
  logic [NumSlots-1:0] closing;
  logic [NumSlots-1:0] closing_remap;

  assign discard       = restart ? window_open : '0;
  assign window_remap  = boundary ? (remap & window_open) : '0;
  assign close_clear   = close_taken ? NumSlots'(1) << close_slot : '0;
  assign closing_set   = set_close & (window_short | window_remap);
  assign closing_remap = boundary ? (remap & closing) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_open   <= '0;
      window_short  <= '0;
      closing       <= '0;
      closing_short <= '0;
    end else begin
      if (boundary) begin
        window_short <= (window_short | window_remap) & ~set_start & ~discard;
        window_open  <= (window_open & ~set_close & ~discard) | set_start;
      end
      closing       <= (closing & ~close_clear) | set_close;
      closing_short <= ((closing_short | closing_remap) & ~close_clear) | closing_set;
    end
  end

endmodule
