// Neighbour sampler

module gna_edge_sampler
  import gna_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    input  logic    [            2:0] sample_log2_i,
    input  logic    [           31:0] seed_i,
    // Destination vertices in order
    input  logic                      vertex_valid_i,
    output logic                      vertex_ready_o,
    input  vertex_t                   vertex_i,
    input  logic    [           31:0] vertex_base_i,
    input  logic    [           31:0] vertex_degree_i,
    // Header and edge-position items
    output logic                      item_valid_o,
    input  logic                      item_ready_i,
    output logic                      item_head_o,
    output logic                      item_last_o,
    output vertex_t                   item_vertex_o,
    output logic    [DegreeWidth-1:0] item_count_o,
    output logic    [           31:0] item_position_o,
    output logic                      busy_o
);

  localparam int unsigned Stages = 9;
  localparam int unsigned ProductWidth = 38;
  localparam int unsigned LowWidth = ProductWidth / 2;
  localparam int unsigned HighWidth = ProductWidth - LowWidth;
  localparam logic [3:0][31:0] RoundConstant = {
    32'h5CEDC834, 32'hF39CC060, 32'h7F4A7C15, 32'h9E3779B9
  };

  typedef struct packed {
    logic                   head;
    logic                   last;
    vertex_t                vertex;
    logic [DegreeWidth-1:0] count;
    logic                   strided;
    logic [DegreeWidth-1:0] step;
    logic [31:0]            position;
  } lane_t;

  // Add the halves apart and pick the upper sum by the lower carry. Synthesis builds a
  // 32-bit add as one ripple chain, which leaves no room for the logic around it.
  function automatic logic [31:0] add_split(input logic [31:0] a, input logic [31:0] b);
    logic [16:0] low;
    logic [15:0] high_zero;
    logic [15:0] high_one;
    low = {1'b0, a[15:0]} + {1'b0, b[15:0]};
    high_zero = a[31:16] + b[31:16];
    high_one = a[31:16] + b[31:16] + 16'd1;
    return {low[16] ? high_one : high_zero, low[15:0]};
  endfunction

  // One round of the ARX hash, returning {x, y}
  function automatic logic [63:0] arx_round(input logic [31:0] x, input logic [31:0] y,
                                            input logic [31:0] constant);
    logic [31:0] x_next;
    logic [31:0] y_next;
    x_next = add_split({x[7:0], x[31:8]}, y) ^ constant;
    y_next = {y[28:0], y[31:29]} ^ x_next;
    return {x_next, y_next};
  endfunction

  logic advance;

  // Generator state
  logic busy_q;
  logic header_q;
  vertex_t vertex_q;
  logic [31:0] base_q;
  logic [31:0] degree_q;
  logic [DegreeWidth-1:0] count_q;
  logic strided_q;
  logic [DegreeWidth-1:0] step_q;
  logic [LowWidth-1:0] acc_low_q;
  logic [HighWidth-1:0] acc_high_q;
  logic acc_carry_q;
  logic [LowWidth-1:0] next_low_q;
  logic [HighWidth-1:0] next_high_q;
  logic next_carry_q;
  logic [LowWidth:0] next_low_sum;
  logic emit;
  logic emit_last;
  logic finish;
  logic load;
  logic [DegreeWidth-1:0] limit;
  logic load_strided;

  // Pipeline
  logic [Stages:1] valid_q;
  lane_t [Stages:1] lane_q;
  logic [31:0] x1_q, y1_q, x2_q, y2_q, x3_q, y3_q, hash4_q;
  logic [ProductWidth-1:0] acc_low1_q;
  logic [ProductWidth-1:0] acc_high1_q;
  logic [31:0] low2_q;
  logic [31:0] start2_q;
  logic [31:0] high2_q;
  logic [31:0] length3_q;
  logic [31:0] length4_q;
  logic [31:0] offset;
  logic [63:0] round0;
  logic [63:0] round1;
  logic [63:0] round2;
  logic [63:0] round3;
  logic [31:0] unused_round3_x;
  lane_t lane0;

  assign advance = !valid_q[Stages] || item_ready_i;

  // Step through the header and strata of one vertex
  assign limit = DegreeWidth'(1) << sample_log2_i;
  assign load_strided = vertex_degree_i > 32'(limit);
  assign emit = busy_q && advance;
  assign emit_last = header_q ? (count_q == '0) : (step_q == count_q - 1'b1);
  assign finish = emit && emit_last;
  assign vertex_ready_o = advance && (!busy_q || finish);
  assign load = vertex_valid_i && vertex_ready_o;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      busy_q   <= 1'b0;
      header_q <= 1'b0;
      step_q   <= '0;
    end else if (load) begin
      busy_q   <= 1'b1;
      header_q <= 1'b1;
      step_q   <= '0;
    end else if (emit) begin
      if (finish) begin
        busy_q <= 1'b0;
      end
      header_q <= 1'b0;
      if (!header_q) begin
        step_q <= step_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      vertex_q  <= vertex_i;
      base_q    <= vertex_base_i;
      degree_q  <= vertex_degree_i;
      strided_q <= load_strided;
      count_q   <= load_strided ? limit : vertex_degree_i[DegreeWidth-1:0];
    end
  end

  // Accumulate s * deg and (s + 1) * deg for the stratum bounds. Each half adds
  // on its own and the carry between them waits a step, so a value is its upper
  // half plus the carry, above its lower half.
  assign next_low_sum = next_low_q + (LowWidth + 1)'(degree_q[LowWidth-1:0]);

  always_ff @(posedge clk_i) begin
    if (load) begin
      acc_low_q    <= '0;
      acc_high_q   <= '0;
      acc_carry_q  <= 1'b0;
      next_low_q   <= vertex_degree_i[LowWidth-1:0];
      next_high_q  <= HighWidth'(vertex_degree_i[31:LowWidth]);
      next_carry_q <= 1'b0;
    end else if (emit && !header_q) begin
      acc_low_q    <= next_low_q;
      acc_high_q   <= next_high_q;
      acc_carry_q  <= next_carry_q;
      next_low_q   <= next_low_sum[LowWidth-1:0];
      next_high_q  <= next_high_q + HighWidth'(degree_q[31:LowWidth]) + HighWidth'(next_carry_q);
      next_carry_q <= next_low_sum[LowWidth];
    end
  end

  // Run the first hash round and the stratum products
  assign lane0 = '{
          head: header_q,
          last: emit_last,
          vertex: vertex_q,
          count: count_q,
          strided: strided_q,
          step: step_q,
          position: base_q
      };
  assign round0 = arx_round(vertex_q, seed_i ^ {step_q[4:0], 27'd0}, RoundConstant[0]);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[Stages-1:1], emit};
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      lane_q[1] <= lane0;
      {x1_q, y1_q} <= round0;
      acc_low1_q <= {acc_high_q + HighWidth'(acc_carry_q), acc_low_q};
      acc_high1_q <= {next_high_q + HighWidth'(next_carry_q), next_low_q};
    end
  end

  // Run the second round and shift out the stratum bounds
  assign round1 = arx_round(x1_q, y1_q, RoundConstant[1]);

  always_ff @(posedge clk_i) begin
    if (advance) begin
      lane_q[2] <= lane_q[1];
      {x2_q, y2_q} <= round1;
      low2_q <= 32'(acc_low1_q >> sample_log2_i);
      high2_q <= 32'(acc_high1_q >> sample_log2_i);
      start2_q <= lane_q[1].strided ? 32'(acc_low1_q >> sample_log2_i) : 32'(lane_q[1].step);
    end
  end

  // Run the third round and form the stratum length and base position
  assign round2 = arx_round(x2_q, y2_q, RoundConstant[2]);

  always_ff @(posedge clk_i) begin
    if (advance) begin
      lane_q[3] <= lane_q[2];
      lane_q[3].position <= add_split(lane_q[2].position, start2_q);
      {x3_q, y3_q} <= round2;
      length3_q <= high2_q - low2_q;
    end
  end

  // Finish the hash. The length of a lane that is not strided is taken as zero, so that
  // its offset is zero without a select at the end.
  assign round3 = arx_round(x3_q, y3_q, RoundConstant[3]);
  assign unused_round3_x = round3[63:32];

  always_ff @(posedge clk_i) begin
    if (advance) begin
      lane_q[4] <= lane_q[3];
      hash4_q   <= round3[31:0];
      length4_q <= lane_q[3].strided ? length3_q : 32'd0;
    end
  end

  // Scale the hash into the stratum
  gna_edge_mulhi u_mulhi (
      .clk_i   (clk_i),
      .enable_i(advance),
      .a_i     (hash4_q),
      .b_i     (length4_q),
      .high_o  (offset)
  );

  always_ff @(posedge clk_i) begin
    if (advance) begin
      lane_q[5] <= lane_q[4];
      lane_q[6] <= lane_q[5];
      lane_q[7] <= lane_q[6];
      lane_q[8] <= lane_q[7];
    end
  end

  // Add the offset within the stratum
  always_ff @(posedge clk_i) begin
    if (advance) begin
      lane_q[9] <= lane_q[8];
      lane_q[9].position <= add_split(lane_q[8].position, offset);
    end
  end

  assign item_valid_o = valid_q[Stages];
  assign item_head_o = lane_q[Stages].head;
  assign item_last_o = lane_q[Stages].last;
  assign item_vertex_o = lane_q[Stages].vertex;
  assign item_count_o = lane_q[Stages].count;
  assign item_position_o = lane_q[Stages].position;
  assign busy_o = busy_q || (valid_q != '0);

endmodule
