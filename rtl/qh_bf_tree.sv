module qh_bf_tree
  import qh_pkg::*;
  import qh_bf_pkg::*;
(
    input  logic                          clk,
    input  lane_sum_t [InputsPerBeat-1:0] lane,
    output beat_sum_t                     sum
);

  // registered adder levels
  for (genvar level = 0; level <= TreeLevels; level++) begin : g_level
    localparam int unsigned Nodes = InputsPerBeat >> level;
    localparam int unsigned Width = LaneWidth + level;

    logic [Nodes-1:0][Width-1:0] re;
    logic [Nodes-1:0][Width-1:0] im;

    if (level == 0) begin : g_leaf
      for (genvar n = 0; n < Nodes; n++) begin : g_node
        assign re[n] = lane[n].re;
        assign im[n] = lane[n].im;
      end
    end else begin : g_add
      logic [2*Nodes-1:0][Width-2:0] child_re;
      logic [2*Nodes-1:0][Width-2:0] child_im;

      assign child_re = g_level[level-1].re;
      assign child_im = g_level[level-1].im;

      for (genvar n = 0; n < Nodes; n++) begin : g_node
        always_ff @(posedge clk) begin
          re[n] <= Width'($signed(child_re[2*n])) + Width'($signed(child_re[2*n+1]));
          im[n] <= Width'($signed(child_im[2*n])) + Width'($signed(child_im[2*n+1]));
        end
      end
    end
  end

  assign sum.re = g_level[TreeLevels].re[0];
  assign sum.im = g_level[TreeLevels].im[0];

endmodule
