// Reset synchroniser: asserts the internal active-low reset asynchronously with
// arst_n and releases it synchronously, on the second rising edge of clk after arst_n
// rises. The only reset synchroniser of a block.
module dsp_reset_sync (
    input  wire clk,
    input  wire arst_n,
    output wire rst_n_sync
);

  reg rsync_meta;  // first stage: may go metastable when arst_n is released
  reg rsync_out;  // second stage: drives the internal reset tree

  always @(posedge clk or negedge arst_n) begin
    if (!arst_n) begin
      rsync_meta <= 1'b0;
      rsync_out  <= 1'b0;
    end else begin
      rsync_meta <= 1'b1;
      rsync_out  <= rsync_meta;
    end
  end

  assign rst_n_sync = rsync_out;

endmodule
