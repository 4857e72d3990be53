module qh_bf_delay #(
    parameter int unsigned Width = 1,
    parameter int unsigned Depth = 1,
    parameter bit Resettable = 1'b0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [Width-1:0] in,
    output logic [Width-1:0] out
);

  logic [Depth-1:0][Width-1:0] stage;

  if (Resettable) begin : g_reset
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int unsigned i = 0; i < Depth; i++) begin
          stage[i] <= '0;
        end
      end else begin
        stage[0] <= in;
        for (int unsigned i = 1; i < Depth; i++) begin
          stage[i] <= stage[i-1];
        end
      end
    end
  end else begin : g_plain
    logic unused_rst_n;
    assign unused_rst_n = rst_n;

    always_ff @(posedge clk) begin
      stage[0] <= in;
      for (int unsigned i = 1; i < Depth; i++) begin
        stage[i] <= stage[i-1];
      end
    end
  end

  assign out = stage[Depth-1];

endmodule
