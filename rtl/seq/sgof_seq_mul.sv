// =============================================================================
// sgof_seq_mul.sv : shift-add multiplier for buffer sizes
// =============================================================================

module sgof_seq_mul #(
    parameter int unsigned AW = 32,
    parameter int unsigned BW = 12,
    localparam int unsigned ProductW = AW + BW
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                clear_i,
    input  logic                start_i,
    input  logic [      AW-1:0] a_i,
    input  logic [      BW-1:0] b_i,
    output logic                done_o,
    output logic [ProductW-1:0] product_o
);

  localparam int unsigned CountW = $clog2(BW + 1);

  logic [      AW-1:0] multiplicand_q;
  logic [ProductW-1:0] partial_q;
  logic [  CountW-1:0] count_q;
  logic                busy_q;
  logic                done_q;
  logic [        AW:0] upper_sum;

  // One AW-bit add per step, least significant multiplier bit first
  assign upper_sum = {1'b0, partial_q[ProductW-1:BW]} + ((partial_q[0]) ? {1'b0, multiplicand_q} : '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
      count_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        busy_q  <= 1'b1;
        count_q <= CountW'(BW);
      end else if (busy_q) begin
        count_q <= count_q - 1'b1;
        if (count_q == CountW'(1'b1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      multiplicand_q <= a_i;
      partial_q      <= {{AW{1'b0}}, b_i};
    end else if (busy_q) begin
      partial_q <= {upper_sum, partial_q[BW-1:1]};
    end
  end

  assign done_o    = done_q;
  assign product_o = partial_q;

endmodule
