// =============================================================================
// nyl_rst_sync.sv
// Reset synchronizer, asynchronous assert, synchronous deassert
// =============================================================================

module nyl_rst_sync (
    input  logic clk,
    input  logic rst_n_async,
    output logic rst_n_sync
);

  // The second stage drives the asynchronous reset of the block while the
  // chain itself is clocked, which is the purpose of this module.
  /* verilator lint_off SYNCASYNCNET */
  logic [1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_n_sync = sync_q[1];

endmodule
