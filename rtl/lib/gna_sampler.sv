// Neighbour sampler

module gna_sampler
  import gna_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    input  logic    [DegreeWidth-1:0] sample_limit_i,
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

  localparam int unsigned FrontStages = 6;
  localparam int unsigned Stages = 9;
  localparam int unsigned HalfWidth = 16;
  localparam logic [3:0][31:0] RoundConstant = {
    32'h5CEDC834, 32'hF39CC060, 32'h7F4A7C15, 32'h9E3779B9
  };

  typedef struct packed {
    vertex_t                vertex;
    logic [31:0]            seed;
    logic [31:0]            base;
    logic [DegreeWidth-1:0] degree_low;
    logic [DegreeWidth-1:0] limit;
    logic [DegreeWidth-1:0] count;
    logic                   strided;
  } front_t;

  typedef struct packed {
    logic                   head;
    logic                   last;
    vertex_t                vertex;
    logic [DegreeWidth-1:0] count;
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
  logic load_ready;
  logic load;

  // Divider front end
  logic front_advance;
  logic accept;
  logic entry_strided;
  logic [31:0] entry_reciprocal;
  logic [FrontStages:1] front_valid_q;
  front_t [FrontStages:1] front_q;
  logic [31:0] degree1_q;
  logic [31:0] reciprocal1_q;
  logic [31:0] estimate;
  logic [DegreeWidth-1:0] estimate_product;
  logic [DegreeWidth-1:0] estimate_remainder;
  logic estimate_short;
  logic [31:0] estimate6_q;
  logic short6_q;
  logic [DegreeWidth-1:0] remainder6_q;

  // Generator state
  logic busy_q;
  logic header_q;
  vertex_t vertex_q;
  logic [31:0] seed_q;
  logic [DegreeWidth-1:0] limit_q;
  logic [DegreeWidth-1:0] count_q;
  logic [DegreeWidth-1:0] step_q;
  logic [31:0] quotient_q;
  logic [DegreeWidth-1:0] remainder_q;
  logic [DegreeWidth-1:0] phase_q;
  logic carry_q;
  logic [HalfWidth-1:0] start_low_q;
  logic [HalfWidth-1:0] start_high_q;
  logic start_carry_q;
  logic [DegreeWidth-1:0] phase_sum;
  logic [DegreeWidth-1:0] phase_next;
  logic [DegreeWidth-1:0] carry_sum;
  logic [HalfWidth:0] start_low_sum;
  logic emit;
  logic emit_last;
  logic finish;

  // Item pipeline
  logic [Stages:1] valid_q;
  lane_t [Stages:1] lane_q;
  logic [31:0] x1_q, y1_q, x2_q, y2_q, x3_q, y3_q, hash4_q;
  logic [31:0] length1_q;
  logic [31:0] length2_q;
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
  assign emit = busy_q && advance;
  assign emit_last = header_q ? (count_q == '0) : (step_q == count_q - 1'b1);
  assign finish = emit && emit_last;
  assign load_ready = advance && (!busy_q || finish);
  assign load = front_valid_q[FrontStages] && load_ready;
  assign front_advance = !front_valid_q[FrontStages] || load_ready;
  assign vertex_ready_o = front_advance;
  assign accept = vertex_valid_i && front_advance;

  // Take the vertex with its own limit and seed
  assign entry_strided = vertex_degree_i > 32'(sample_limit_i);

  // Look up floor((2^32 - 1) / K)
  always_comb begin
    unique case (sample_limit_i)
      6'd1: entry_reciprocal = 32'd4294967295;
      6'd2: entry_reciprocal = 32'd2147483647;
      6'd3: entry_reciprocal = 32'd1431655765;
      6'd4: entry_reciprocal = 32'd1073741823;
      6'd5: entry_reciprocal = 32'd858993459;
      6'd6: entry_reciprocal = 32'd715827882;
      6'd7: entry_reciprocal = 32'd613566756;
      6'd8: entry_reciprocal = 32'd536870911;
      6'd9: entry_reciprocal = 32'd477218588;
      6'd10: entry_reciprocal = 32'd429496729;
      6'd11: entry_reciprocal = 32'd390451572;
      6'd12: entry_reciprocal = 32'd357913941;
      6'd13: entry_reciprocal = 32'd330382099;
      6'd14: entry_reciprocal = 32'd306783378;
      6'd15: entry_reciprocal = 32'd286331153;
      6'd16: entry_reciprocal = 32'd268435455;
      6'd17: entry_reciprocal = 32'd252645135;
      6'd18: entry_reciprocal = 32'd238609294;
      6'd19: entry_reciprocal = 32'd226050910;
      6'd20: entry_reciprocal = 32'd214748364;
      6'd21: entry_reciprocal = 32'd204522252;
      6'd22: entry_reciprocal = 32'd195225786;
      6'd23: entry_reciprocal = 32'd186737708;
      6'd24: entry_reciprocal = 32'd178956970;
      6'd25: entry_reciprocal = 32'd171798691;
      6'd26: entry_reciprocal = 32'd165191049;
      6'd27: entry_reciprocal = 32'd159072862;
      6'd28: entry_reciprocal = 32'd153391689;
      6'd29: entry_reciprocal = 32'd148102320;
      6'd30: entry_reciprocal = 32'd143165576;
      6'd31: entry_reciprocal = 32'd138547332;
      6'd32: entry_reciprocal = 32'd134217727;
      default: entry_reciprocal = 32'd0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      front_valid_q <= '0;
    end else if (front_advance) begin
      front_valid_q <= {front_valid_q[FrontStages-1:1], accept};
    end
  end

  always_ff @(posedge clk_i) begin
    if (front_advance) begin
      front_q[1] <= '{
          vertex: vertex_i,
          seed: seed_i,
          base: vertex_base_i,
          degree_low: vertex_degree_i[DegreeWidth-1:0],
          limit: sample_limit_i,
          count: entry_strided ? sample_limit_i : vertex_degree_i[DegreeWidth-1:0],
          strided: entry_strided
      };
      degree1_q <= vertex_degree_i;
      reciprocal1_q <= entry_reciprocal;
    end
  end

  // Estimate deg / K from the reciprocal, exact or one short
  gna_mulhi u_divide (
      .clk_i   (clk_i),
      .enable_i(front_advance),
      .a_i     (degree1_q),
      .b_i     (reciprocal1_q),
      .high_o  (estimate)
  );

  always_ff @(posedge clk_i) begin
    if (front_advance) begin
      front_q[2] <= front_q[1];
      front_q[3] <= front_q[2];
      front_q[4] <= front_q[3];
      front_q[5] <= front_q[4];
      front_q[6] <= front_q[5];
    end
  end

  // Correct the estimate from the low bits alone. The remainder of the estimate
  // is below 2K, which never exceeds 64.
  assign estimate_product = estimate[DegreeWidth-1:0] * front_q[5].limit;
  assign estimate_remainder = front_q[5].degree_low - estimate_product;
  assign estimate_short = estimate_remainder >= front_q[5].limit;

  always_ff @(posedge clk_i) begin
    if (front_advance) begin
      estimate6_q  <= estimate;
      short6_q     <= estimate_short;
      remainder6_q <= estimate_short ? estimate_remainder - front_q[5].limit : estimate_remainder;
    end
  end

  // Step through the header and strata of one vertex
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

  // A vertex that is not strided steps by one edge
  always_ff @(posedge clk_i) begin
    if (load) begin
      vertex_q    <= front_q[FrontStages].vertex;
      seed_q      <= front_q[FrontStages].seed;
      limit_q     <= front_q[FrontStages].limit;
      count_q     <= front_q[FrontStages].count;
      quotient_q  <= front_q[FrontStages].strided ? estimate6_q + 32'(short6_q) : 32'd1;
      remainder_q <= front_q[FrontStages].strided ? remainder6_q : '0;
    end
  end

  // Advance the stratum start by the quotient, plus one where the remainders
  // pass K. The halves of the start add apart and the carry between them waits
  // a step, so the start is its upper half plus the carry, above its lower half.
  assign phase_sum = phase_q + remainder_q;
  assign phase_next = carry_q ? phase_sum - limit_q : phase_sum;
  assign carry_sum = phase_next + remainder_q;
  assign start_low_sum = start_low_q + (HalfWidth + 1)'(quotient_q[HalfWidth-1:0]) +
      (HalfWidth + 1)'(carry_q);

  always_ff @(posedge clk_i) begin
    if (load) begin
      phase_q       <= '0;
      carry_q       <= 1'b0;
      start_low_q   <= front_q[FrontStages].base[HalfWidth-1:0];
      start_high_q  <= front_q[FrontStages].base[31:HalfWidth];
      start_carry_q <= 1'b0;
    end else if (emit && !header_q) begin
      phase_q       <= phase_next;
      carry_q       <= carry_sum >= limit_q;
      start_low_q   <= start_low_sum[HalfWidth-1:0];
      start_high_q  <= start_high_q + quotient_q[31:HalfWidth] + HalfWidth'(start_carry_q);
      start_carry_q <= start_low_sum[HalfWidth];
    end
  end

  // Run the first hash round and settle the stratum start and length
  assign lane0 = '{
          head: header_q,
          last: emit_last,
          vertex: vertex_q,
          count: count_q,
          position: {start_high_q + HalfWidth'(start_carry_q), start_low_q}
      };
  assign round0 = arx_round(vertex_q, seed_q ^ {step_q[4:0], 27'd0}, RoundConstant[0]);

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
      length1_q <= quotient_q + 32'(carry_q);
    end
  end

  // Run the other three rounds
  assign round1 = arx_round(x1_q, y1_q, RoundConstant[1]);
  assign round2 = arx_round(x2_q, y2_q, RoundConstant[2]);
  assign round3 = arx_round(x3_q, y3_q, RoundConstant[3]);
  assign unused_round3_x = round3[63:32];

  always_ff @(posedge clk_i) begin
    if (advance) begin
      lane_q[2] <= lane_q[1];
      lane_q[3] <= lane_q[2];
      lane_q[4] <= lane_q[3];
      {x2_q, y2_q} <= round1;
      {x3_q, y3_q} <= round2;
      hash4_q <= round3[31:0];
      length2_q <= length1_q;
      length3_q <= length2_q;
      length4_q <= length3_q;
    end
  end

  // Scale the hash into the stratum. A vertex that is not strided has a length
  // of one, so its offset is zero.
  gna_mulhi u_mulhi (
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
  assign busy_o = busy_q || (valid_q != '0) || (front_valid_q != '0);

endmodule
