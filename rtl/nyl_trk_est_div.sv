// =============================================================================
// nyl_trk_est_div.sv
// Serial divider of the fit
// =============================================================================

module nyl_trk_est_div #(
    parameter int unsigned RemW  = 49,
    parameter int unsigned DivW  = 35,
    parameter int unsigned QuotW = 12
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             fit_div_start,
    input  logic [ RemW-1:0] fit_div_dividend,
    input  logic [ DivW-1:0] fit_div_divisor,
    output logic             div_fit_done,
    output logic [QuotW-1:0] div_fit_quotient
);

  localparam int unsigned CountW = $clog2(QuotW);
  localparam int unsigned Lead = QuotW - 1;
  localparam int unsigned TopW = RemW - Lead;

  logic              busy_q;
  logic [CountW-1:0] count_q;
  logic              done_q;
  logic [  RemW-1:0] rem_q;

  // One quotient bit per cycle from the top. The divisor is held by the fit,
  // and the remainder moves left past it, with the quotient bits shifted in
  // below. A quotient of 2^(QuotW-1) or more sets the top bit, which the fit
  // takes as saturation, so the bits below it need not be exact.
  logic [  TopW-1:0] top;
  logic [    TopW:0] less;
  logic              digit;
  // The top bit is zero unless the quotient saturates, so the shift drops it
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  RemW-1:0] rem_next;
  /* verilator lint_on UNUSEDSIGNAL */

  assign top   = rem_q[RemW-1:Lead];
  assign less  = {1'b0, top} - (TopW + 1)'(fit_div_divisor);
  assign digit = ~less[TopW];

  always_comb begin
    rem_next = rem_q;
    if (digit) begin
      rem_next[RemW-1:Lead] = less[TopW-1:0];
    end
  end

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
      rem_q <= fit_div_dividend;
    end else if (busy_q) begin
      rem_q <= {rem_next[RemW-2:0], digit};
    end
  end

  assign div_fit_done     = done_q;
  assign div_fit_quotient = rem_q[QuotW-1:0];

endmodule
