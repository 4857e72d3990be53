module qh_acm_checker
  import qh_pkg::*;
#(
    parameter int unsigned AddrWidth = 11
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         handover,
    input snap_tags_t                   tags,
    input logic                         busy,
    input logic                         rd_en,
    input slot_t                        rd_slot,
    input logic                         close_valid,
    input slot_t                        close_slot,
    input snap_count_t                  close_snap_count,
    input snap_count_t                  close_blank_count,
    input logic                         close_done,
    input logic                         bfp_req,
    input slot_t                        bfp_slot,
    input tri_row_idx_t                 bfp_row,
    input logic                         bfp_gnt,
    input logic                         bfp_rvalid,
    input logic                         export_req,
    input slot_t                        export_slot,
    input tri_row_idx_t                 export_row,
    input logic                         export_gnt,
    input logic                         export_rvalid,
    input acc_row_t                     port_rdata,
    input logic                         swap,
    input logic                         blank_read,
    input slot_t                        blank_slot,
    input logic                         blank_drop,
    input logic                         next_ready,
    input logic         [ NumSlots-1:0] fresh,
    input logic                         pass_re,
    input logic         [AddrWidth-1:0] pass_raddr,
    input logic                         port_re,
    input logic         [AddrWidth-1:0] port_raddr,
    input logic                         ram_we,
    input logic         [AddrWidth-1:0] ram_waddr,
    input acc_row_t                     ram_wdata,
    input slot_t                        write_slot,
    input logic                         ahead1_valid,
    input logic         [AddrWidth-1:0] ahead1_addr,
    input logic                         ahead2_valid,
    input logic         [AddrWidth-1:0] ahead2_addr,
    input logic                         s0_valid,
    input logic         [AddrWidth-1:0] s0_addr
);

  localparam int unsigned AccDepth = NumSlots * TriRows;
  localparam int unsigned AgeWidth = 4;
  localparam logic [AgeWidth-1:0] AgeMax = '1;
  localparam logic [AgeWidth-1:0] BlankReadAge = AgeWidth'(8);

  snap_tags_t tags_q;
  logic [NumSlots-1:0] expect_q;
  logic [NumSlots-1:0] held_q;
  logic outstanding_q;

  logic granted;
  slot_t read_slot;
  tri_row_idx_t read_row;
  int unsigned read_addr;
  logic read_zero;
  logic hit_now;
  logic hit1;
  logic hit2;
  logic hit_s0;
  logic pass_hazard;

  // expected closes and releases
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tags_q <= '0;
      expect_q <= '0;
      held_q <= '0;
      outstanding_q <= 1'b0;
    end else begin
      if (handover) begin
        tags_q <= tags;
        for (int s = 0; s < NumSlots; s++) begin
          expect_q[s] <= tags[s].close;
        end
      end else if (close_valid) begin
        expect_q[close_slot] <= 1'b0;
      end
      if (close_valid && !close_done) begin
        held_q[close_slot] <= 1'b1;
        outstanding_q <= 1'b1;
      end else if (close_done) begin
        held_q <= '0;
        outstanding_q <= 1'b0;
      end
    end
  end

  // forwarding is checked against the pipeline as it stands at the grant
  assign granted = bfp_gnt || export_gnt;
  assign read_slot = bfp_req ? bfp_slot : export_slot;
  assign read_row = bfp_req ? bfp_row : export_row;
  assign read_addr = int'(read_slot) * TriRows + int'(read_row);
  assign read_zero = fresh[read_slot];
  assign hit2 = ahead2_valid && int'(ahead2_addr) == read_addr;
  assign hit1 = ahead1_valid && int'(ahead1_addr) == read_addr;
  assign hit_now = ram_we && int'(ram_waddr) == read_addr;
  assign hit_s0 = s0_valid && int'(s0_addr) == read_addr;
  assign pass_hazard = (ahead2_valid && ahead2_addr == pass_raddr)
      || (ahead1_valid && ahead1_addr == pass_raddr) || (ram_we && ram_waddr == pass_raddr);

  // blanked bits after the hand-over
  logic [AgeWidth-1:0] age_q;
  logic [NumSlots-1:0] valid_mask;
  logic [NumSlots-1:0] blanked_now;
  logic [NumSlots-1:0] blanked_q;
  logic [NumSlots-1:0] late_q;
  logic [NumSlots-1:0] read_q;
  logic [NumSlots-1:0] dropped_q;
  logic read_start;
  logic read_close;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      valid_mask[s]  = tags_q[s].valid;
      blanked_now[s] = tags[s].blanked;
    end
  end

  assign read_start = tags_q[blank_slot].start;
  assign read_close = tags_q[blank_slot].close;

  always_ff @(posedge clk) begin
    blanked_q <= blanked_now;
    if (!rst_n) begin
      age_q     <= '0;
      late_q    <= '0;
      read_q    <= '0;
      dropped_q <= '0;
    end else if (handover) begin
      age_q     <= AgeWidth'(1);
      late_q    <= '0;
      read_q    <= '0;
      dropped_q <= '0;
    end else begin
      if (age_q != '0 && age_q != AgeMax) begin
        age_q <= age_q + 1'b1;
      end
      late_q <= late_q | (blanked_now ^ blanked_q);
      if (blank_read) begin
        read_q[blank_slot] <= 1'b1;
      end
      if (blank_drop) begin
        dropped_q[blank_slot] <= 1'b1;
      end
    end
  end

  // ports in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !busy && !rd_en && !close_valid && !bfp_gnt
      && !export_gnt && !bfp_rvalid && !export_rvalid);

  // snapshot half
  a_handover_released :
  assert property (@(posedge clk) disable iff (!rst_n) handover |-> !busy);
  a_busy_after_handover :
  assert property (@(posedge clk) disable iff (!rst_n) handover |=> busy);
  a_read_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> busy && tags_q[rd_slot].valid);
  a_write_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ram_we |-> busy);
  a_swap_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> next_ready);

  // blanked bits are read once for each valid slot, where its rows would begin
  a_blank_read_age :
  assert property (@(posedge clk) disable iff (!rst_n)
      blank_read |-> busy && age_q >= BlankReadAge);
  a_blank_read_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      blank_read |-> valid_mask[blank_slot] && !read_q[blank_slot]);
  a_blank_read_all :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(busy) |-> read_q == valid_mask);
  a_blank_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy && age_q >= BlankReadAge |-> ((blanked_now ^ blanked_q) & valid_mask) == '0);
  a_blank_not_written :
  assert property (@(posedge clk) disable iff (!rst_n) ram_we |-> !dropped_q[write_slot]);

  // window closes
  a_close_tagged :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid |-> expect_q[close_slot]);
  a_close_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid |=> !close_valid);
  a_close_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid |-> !outstanding_q);
  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) close_done |-> close_valid || outstanding_q);
  a_all_closed :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> expect_q == '0);
  a_no_write_before_release :
  assert property (@(posedge clk) disable iff (!rst_n) ram_we |-> !held_q[write_slot]);

  // port reads
  a_bfp_gnt :
  assert property (@(posedge clk) disable iff (!rst_n) bfp_gnt == bfp_req);
  a_export_gnt :
  assert property (@(posedge clk) disable iff (!rst_n) export_gnt == (export_req && !bfp_req));
  a_bfp_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      bfp_req && bfp_gnt |-> ##AccReadLatency bfp_rvalid);
  a_export_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      export_req && export_gnt |-> ##AccReadLatency export_rvalid);
  a_bfp_rvalid :
  assert property (@(posedge clk) disable iff (!rst_n) bfp_rvalid |-> $past(
      bfp_req && bfp_gnt, AccReadLatency
  ));
  a_export_rvalid :
  assert property (@(posedge clk) disable iff (!rst_n) export_rvalid |-> $past(
      export_req && export_gnt, AccReadLatency
  ));
  a_one_ram_read :
  assert property (@(posedge clk) disable iff (!rst_n) port_re |-> !pass_re);
  a_port_read_next :
  assert property (@(posedge clk) disable iff (!rst_n) port_re == $past(granted));
  a_port_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      granted |-> read_addr < AccDepth ##1 int'(port_raddr) == $past(
      read_addr
  ));

  // forwarding, newest write first
  a_forward_two :
  assert property (@(posedge clk) disable iff (!rst_n)
      granted && !read_zero && hit2 |-> ##AccReadLatency port_rdata == ram_wdata);
  a_forward_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      granted && !read_zero && !hit2 && hit1 |-> ##AccReadLatency
      port_rdata == $past(
      ram_wdata, 1
  ));
  a_forward_now :
  assert property (@(posedge clk) disable iff (!rst_n)
      granted && !read_zero && !hit2 && !hit1 && hit_now |-> ##AccReadLatency
      port_rdata == $past(
      ram_wdata, 2
  ));
  a_fresh_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      granted && read_zero |-> ##AccReadLatency port_rdata == '0);

  // no pass read hazard
  a_pass_no_hazard :
  assert property (@(posedge clk) disable iff (!rst_n) pass_re |-> !pass_hazard);
  a_write_addr :
  assert property (@(posedge clk) disable iff (!rst_n) ram_we |-> int'(ram_waddr) < AccDepth);

  // port reads hitting the pass
  c_read_row_in_s0 :
  cover property (@(posedge clk) disable iff (!rst_n) granted && !read_zero && hit_s0);
  c_read_row_in_s1 :
  cover property (@(posedge clk) disable iff (!rst_n) granted && !read_zero && hit2);
  c_read_row_in_s2 :
  cover property (@(posedge clk) disable iff (!rst_n) granted && !read_zero && hit1);
  c_read_row_in_s3 :
  cover property (@(posedge clk) disable iff (!rst_n) granted && !read_zero && hit_now);

  // blanked snapshots by their marks
  c_acm_blanked_snapshot :
  cover property (@(posedge clk) disable iff (!rst_n) blank_drop && !read_start && !read_close);
  c_acm_blanked_start :
  cover property (@(posedge clk) disable iff (!rst_n) blank_drop && read_start && !read_close);
  c_acm_blanked_close :
  cover property (@(posedge clk) disable iff (!rst_n) blank_drop && !read_start && read_close);
  c_acm_blanked_close_start :
  cover property (@(posedge clk) disable iff (!rst_n) blank_drop && read_start && read_close);
  c_acm_blanked_late :
  cover property (@(posedge clk) disable iff (!rst_n)
      blank_drop && late_q[blank_slot] && age_q == BlankReadAge);
  c_acm_blanked_window :
  cover property (@(posedge clk) disable iff (!rst_n)
      close_valid && close_snap_count == '0 && close_blank_count != '0);

endmodule
