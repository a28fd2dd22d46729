// Reset synchronizer, asserted asynchronously and released after two clocks
module mg_reset_sync (
    clk,
    rst_n_in,
    rst_n_out
);
  input clk;
  input rst_n_in;
  output rst_n_out;

  // two flops, kept apart so that only the last one drives resets
  reg first_stage;
  reg second_stage;

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      first_stage  <= 1'b0;
      second_stage <= 1'b0;
    end else begin
      first_stage  <= 1'b1;
      second_stage <= first_stage;
    end
  end

  assign rst_n_out = second_stage;

endmodule
