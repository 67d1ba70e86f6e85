// Sequential multiplier of the servo: 48-bit signed by 32-bit unsigned, exact.
// We issue one 17 by 17 signed partial product of 16-bit slices per cycle, lowest column first, and add
// them into a 36-bit accumulator that shifts out 16 product bits whenever a new column starts. A narrow
// operation (second operand below 2^16) takes three partial products, a wide one six. The product
// register is loaded, and o_done pulses, in the cycle after the last partial product is added.
module lh_servo_mul (
    input logic i_clk,
    input logic i_rst_n,

    input logic               i_start,
    input logic signed [47:0] i_a,
    input logic        [31:0] i_b,
    input logic               i_wide,

    output logic               o_done,
    output logic signed [79:0] o_product
);

  localparam int SLICE_W = 16;
  localparam int PART_W = 34;
  localparam int ACC_W = 36;
  localparam int LOW_W = 48;
  localparam int NARROW_PARTS = 3;
  localparam int WIDE_PARTS = 6;

  logic signed [47:0] a_r;
  logic [31:0] b_r;
  logic wide_r;

  // Issue
  logic issuing_r;
  logic [2:0] part_r;
  logic [1:0] a_index;
  logic b_index;
  logic new_column;
  logic last_part;

  always_comb begin
    a_index = 2'd0;
    b_index = 1'b0;
    new_column = 1'b1;
    if (wide_r) begin
      case (part_r)
        3'd0: a_index = 2'd0;
        3'd1: a_index = 2'd1;
        3'd2: begin
          a_index = 2'd0;
          b_index = 1'b1;
          new_column = 1'b0;
        end
        3'd3: a_index = 2'd2;
        3'd4: begin
          a_index = 2'd1;
          b_index = 1'b1;
          new_column = 1'b0;
        end
        default: begin
          a_index = 2'd2;
          b_index = 1'b1;
        end
      endcase
    end else begin
      a_index = part_r[1:0];
    end
    last_part = wide_r ? (part_r == 3'(WIDE_PARTS - 1)) : (part_r == 3'(NARROW_PARTS - 1));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issuing_r <= 1'b0;
      part_r <= '0;
    end else if (i_start) begin
      issuing_r <= 1'b1;
      part_r <= '0;
    end else if (issuing_r) begin
      issuing_r <= !last_part;
      part_r <= part_r + 3'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      a_r <= i_a;
      b_r <= i_b;
      wide_r <= i_wide;
    end
  end

  // Slice select
  logic signed [SLICE_W:0] a_slice_r;
  logic signed [SLICE_W:0] b_slice_r;
  logic select_valid_r;
  logic select_first_r;
  logic select_new_column_r;
  logic select_last_r;

  always_ff @(posedge i_clk) begin
    case (a_index)
      2'd0:    a_slice_r <= {1'b0, a_r[15:0]};
      2'd1:    a_slice_r <= {1'b0, a_r[31:16]};
      default: a_slice_r <= {a_r[47], a_r[47:32]};
    endcase
    b_slice_r <= b_index ? {1'b0, b_r[31:16]} : {1'b0, b_r[15:0]};
    select_first_r <= part_r == 3'd0;
    select_new_column_r <= new_column;
    select_last_r <= last_part;
  end

  // Partial product
  logic signed [PART_W-1:0] part_product_r;
  logic product_valid_r;
  logic product_first_r;
  logic product_new_column_r;
  logic product_last_r;

  always_ff @(posedge i_clk) begin
    part_product_r <= a_slice_r * b_slice_r;
    product_first_r <= select_first_r;
    product_new_column_r <= select_new_column_r;
    product_last_r <= select_last_r;
  end

  // Column accumulate
  logic signed [ACC_W-1:0] acc_r;
  logic [LOW_W-1:0] low_r;
  logic finish_r;
  logic done_r;
  logic signed [79:0] product_r;
  logic signed [ACC_W-1:0] acc_base;

  always_comb begin
    if (product_first_r) begin
      acc_base = '0;
    end else if (product_new_column_r) begin
      acc_base = acc_r >>> SLICE_W;
    end else begin
      acc_base = acc_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (product_valid_r) begin
      acc_r <= acc_base + ACC_W'(part_product_r);
      if (product_new_column_r && !product_first_r) begin
        low_r <= {acc_r[SLICE_W-1:0], low_r[LOW_W-1:SLICE_W]};
      end
    end
    if (finish_r) begin
      if (wide_r) begin
        product_r <= 80'($signed({acc_r, low_r}));
      end else begin
        product_r <= 80'($signed({acc_r, low_r[LOW_W-1:SLICE_W]}));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      select_valid_r <= 1'b0;
      product_valid_r <= 1'b0;
      finish_r <= 1'b0;
      done_r <= 1'b0;
    end else begin
      select_valid_r <= issuing_r;
      product_valid_r <= select_valid_r;
      finish_r <= product_valid_r && product_last_r;
      done_r <= finish_r;
    end
  end

  assign o_done = done_r;
  assign o_product = product_r;

`ifndef SYNTHESIS
  // A narrow operation has no upper slice in its second operand
  a_narrow_operand :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n)) i_start && !i_wide |-> i_b[31:16] == '0);

  // Operands are held until the product is out, and a new start waits for it
  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      i_start |-> !(issuing_r || select_valid_r || product_valid_r || finish_r));

  a_exact_product :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n))
      done_r |-> product_r == 80'(a_r * $signed(
      {1'b0, b_r}
  )));
`endif

endmodule
