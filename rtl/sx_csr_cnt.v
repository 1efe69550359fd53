// =============================================================================
// sx_csr_cnt.v : saturating event counter, cleared by write
// =============================================================================

module sx_csr_cnt #(
    parameter INC_W = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [INC_W-1:0] cnt_increment,
    input  wire             cnt_clear,
    output wire [     31:0] cnt_value
);

  localparam CNT_W = 32;

  // The increment is registered before the add to keep the adder off the
  // event logic. An increment therefore lands one edge after its event.
  reg  [INC_W-1:0] cnt_increment_q1;
  reg  [CNT_W-1:0] cnt_value_q;
  wire [  CNT_W:0] cnt_sum;

  assign cnt_sum = {1'b0, cnt_value_q} + {{(CNT_W + 1 - INC_W) {1'b0}}, cnt_increment_q1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_increment_q1 <= {INC_W{1'b0}};
      cnt_value_q      <= {CNT_W{1'b0}};
    end else begin
      cnt_increment_q1 <= cnt_increment;
      if (cnt_clear) begin
        cnt_value_q <= {{(CNT_W - INC_W) {1'b0}}, cnt_increment_q1};
      end else if (cnt_sum[CNT_W]) begin
        cnt_value_q <= {CNT_W{1'b1}};
      end else begin
        cnt_value_q <= cnt_sum[CNT_W-1:0];
      end
    end
  end

  assign cnt_value = cnt_value_q;

endmodule
