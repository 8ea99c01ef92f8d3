// =============================================================================
// nyl_trk_est_div.sv
// Serial restoring divider of the fit
// =============================================================================

module nyl_trk_est_div
  import nyl_trk_est_pkg::*;
#(
    parameter int unsigned RemW = TrkDividendW + 1,
    parameter int unsigned DivW = TrkDivisorW + 1,
    parameter int unsigned QuotW = TrkQuotW
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             fit_div_start,
    input  logic [RemW-1:0]  fit_div_dividend,
    input  logic [DivW-1:0]  fit_div_divisor,
    output logic             div_fit_done,
    output logic [QuotW-1:0] div_fit_quotient
);

  localparam int unsigned CountW = $clog2(QuotW);

  logic              busy_q;
  logic [CountW-1:0] count_q;
  logic              done_q;
  logic [RemW-1:0]   rem_q;
  logic [RemW-1:0]   shifted_q;
  logic [QuotW-1:0]  quot_q;
  logic [RemW:0]     trial;

  // One quotient bit per cycle, from bit QuotW-1
  assign trial = {1'b0, rem_q} - {1'b0, shifted_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      count_q <= '0;
      done_q  <= 1'b0;
    end else begin
      done_q <= busy_q & (count_q == '0) & ~fit_div_start;
      if (fit_div_start) begin
        busy_q  <= 1'b1;
        count_q <= CountW'(QuotW - 1);
      end else if (busy_q) begin
        busy_q  <= (count_q != '0);
        count_q <= count_q - CountW'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fit_div_start) begin
      rem_q     <= fit_div_dividend;
      shifted_q <= RemW'(fit_div_divisor) << (QuotW - 1);
      quot_q    <= '0;
    end else if (busy_q) begin
      if (!trial[RemW]) begin
        rem_q <= trial[RemW-1:0];
      end
      quot_q    <= {quot_q[QuotW-2:0], ~trial[RemW]};
      shifted_q <= shifted_q >> 1;
    end
  end

  assign div_fit_done     = done_q;
  assign div_fit_quotient = quot_q;

endmodule
