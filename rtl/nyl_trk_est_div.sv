// =============================================================================
// nyl_trk_est_div.sv
// Radix-4 serial divider of the fit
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

  localparam int unsigned Digits = QuotW / 2;
  localparam int unsigned CountW = $clog2(Digits);
  localparam int unsigned Lead = QuotW - 2;

  logic              busy_q;
  logic [CountW-1:0] count_q;
  logic              done_q;
  logic [  RemW-1:0] rem_q;
  logic [  RemW-1:0] once_q;
  logic [  RemW-1:0] thrice_q;
  logic [ QuotW-1:0] quot_q;

  // Two quotient bits per cycle, from the top pair
  logic [    RemW:0] less_once;
  logic [    RemW:0] less_twice;
  logic [    RemW:0] less_thrice;
  logic [       1:0] digit;
  logic [  RemW-1:0] rem_next;

  assign less_once   = {1'b0, rem_q} - {1'b0, once_q};
  assign less_twice  = {1'b0, rem_q} - {once_q, 1'b0};
  assign less_thrice = {1'b0, rem_q} - {1'b0, thrice_q};

  always_comb begin
    if (!less_thrice[RemW]) begin
      digit    = 2'd3;
      rem_next = less_thrice[RemW-1:0];
    end else if (!less_twice[RemW]) begin
      digit    = 2'd2;
      rem_next = less_twice[RemW-1:0];
    end else if (!less_once[RemW]) begin
      digit    = 2'd1;
      rem_next = less_once[RemW-1:0];
    end else begin
      digit    = 2'd0;
      rem_next = rem_q;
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
        count_q <= CountW'(Digits - 1);
      end else if (busy_q) begin
        busy_q  <= (count_q != '0);
        count_q <= count_q - CountW'(1);
      end
    end
  end

  // The divisor stays below 2^DivW, so its shifted multiples fit the remainder
  always_ff @(posedge clk) begin
    if (fit_div_start) begin
      rem_q    <= fit_div_dividend;
      once_q   <= RemW'(fit_div_divisor) << Lead;
      thrice_q <= (RemW'(fit_div_divisor) + (RemW'(fit_div_divisor) << 1)) << Lead;
      quot_q   <= '0;
    end else if (busy_q) begin
      rem_q    <= rem_next;
      once_q   <= once_q >> 2;
      thrice_q <= thrice_q >> 2;
      quot_q   <= {quot_q[QuotW-3:0], digit};
    end
  end

  assign div_fit_done     = done_q;
  assign div_fit_quotient = quot_q;

endmodule
