// Reset synchronizer

module jh_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // Assert at once, release after two clocks
  jh_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sync (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .async_i(1'b1),
      .sync_o (rst_no)
  );

endmodule
