// Combination array processing element

module gna_comb_pe (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               flush_i,
    // Hold of the array, a cycle ahead of this element's copy
    input  logic               hold_i,
    input  logic               valid_i,
    input  logic               first_i,
    input  logic               last_i,
    input  logic signed [ 7:0] feature_i,
    input  logic signed [ 7:0] weight_i,
    output logic               valid_o,
    output logic               first_o,
    output logic               last_o,
    output logic signed [ 7:0] feature_o,
    output logic signed [ 7:0] weight_o,
    output logic               done_o,
    output logic               done_high_o,
    output logic        [15:0] sum_low_o,
    output logic        [15:0] sum_high_o,
    output logic               held_o,
    // Enabled by the operands in its registers. The array adds those arriving at column 0.
    output logic               enabled_o
);

  logic signed [15:0] product_q;
  logic        [15:0] low_q;
  logic        [15:0] high_q;
  logic               carry_q;
  logic               sign_q;
  logic               high_valid_q;
  logic               high_first_q;
  logic               done_q;
  logic               done_high_q;
  logic        [16:0] low_sum;
  logic               hold_q;

  // Copy the hold. Every element takes its own copy so that no hold net reaches more
  // than one element's registers, and the block is kept because synthesis would join
  // the equal copies.
  (* keep *)
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= hold_i;
    end
  end

  // Pass operands and flags on to the neighbours
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      valid_o <= 1'b0;
      first_o <= 1'b0;
      last_o  <= 1'b0;
    end else if (!hold_q) begin
      valid_o <= valid_i;
      first_o <= valid_i && first_i;
      last_o  <= valid_i && last_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i && !hold_q) begin
      feature_o <= feature_i;
      weight_o  <= weight_i;
      product_q <= feature_i * weight_i;
    end
  end

  // Accumulate the low half, letting the first product of a tile replace the finished sum.
  // The high half follows one cycle later with the carry, so the 32-bit add is split in two.
  assign low_sum = {1'b0, (first_o ? 16'd0 : low_q)} + {1'b0, product_q[15:0]};

  always_ff @(posedge clk_i) begin
    if (valid_o && !hold_q) begin
      low_q        <= low_sum[15:0];
      carry_q      <= low_sum[16];
      sign_q       <= product_q[15];
      high_first_q <= first_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      high_valid_q <= 1'b0;
    end else if (!hold_q) begin
      high_valid_q <= valid_o;
    end
  end

  // Accumulate the high half
  always_ff @(posedge clk_i) begin
    if (high_valid_q && !hold_q) begin
      high_q <= (high_first_q ? 16'd0 : high_q) + {16{sign_q}} + {15'd0, carry_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      done_q      <= 1'b0;
      done_high_q <= 1'b0;
    end else if (!hold_q) begin
      done_q      <= valid_o && last_o;
      done_high_q <= done_q;
    end
  end

  assign done_o      = done_q;
  assign done_high_o = done_high_q;
  assign sum_low_o   = low_q;
  assign sum_high_o  = high_q;
  assign held_o      = hold_q;
  assign enabled_o   = valid_o && !hold_q;

endmodule
