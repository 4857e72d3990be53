bind qh_fifo qh_fifo_checker #(
    .Width(Width),
    .Depth(Depth)
) u_qh_fifo_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .full (full),
    .pop  (pop),
    .rdata(rdata),
    .empty(empty),
    .count(count)
);
