// Descriptor decode, validation and pass configuration

module gna_cmd_decode
  import gna_pkg::*;
  import gna_cmd_regs_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic      [DescKeptBeats*BeatWidth-1:0] desc_i,
    input  logic                                    check_i,
    output logic                                    invalid_o,
    output logic                                    combine_first_o,
    output addr_t                                   bias_addr_o,
    output logic      [                        6:0] bias_beats_o,
    output pass_cfg_t                               main_cfg_o,
    output pass_cfg_t                               transform_cfg_o,
    output pass_cfg_t                               aggregate_cfg_o
);

  localparam logic [DegreeWidth-1:0] MaxLimit = DegreeWidth'(MaxSample);
  localparam logic [DegreeWidth-1:0] MaxThreshold = DegreeWidth'(MaxSample);
  localparam logic [31:0] MaxVertices = 32'h0100_0000;

  // Blocks of a row of the given length
  function automatic logic [BlockCountWidth-1:0] row_blocks(input logic [FeatureWidth-1:0] length);
    logic [FeatureWidth:0] rounded;
    rounded = {1'b0, length} + (FeatureWidth + 1)'(BlockBytes - 1);
    return BlockCountWidth'(rounded >> 6);
  endfunction

  // Tile size: 32 * floor(64 / blocks), at least 32 vertices
  function automatic logic [TileWidth-1:0] tile_size(input logic [BlockCountWidth-1:0] blocks);
    logic [6:0] groups;
    unique case (blocks) inside
      7'd1: groups = 7'd64;
      7'd2: groups = 7'd32;
      7'd3: groups = 7'd21;
      7'd4: groups = 7'd16;
      7'd5: groups = 7'd12;
      7'd6: groups = 7'd10;
      7'd7: groups = 7'd9;
      7'd8: groups = 7'd8;
      7'd9: groups = 7'd7;
      7'd10: groups = 7'd6;
      [7'd11 : 7'd12]: groups = 7'd5;
      [7'd13 : 7'd16]: groups = 7'd4;
      [7'd17 : 7'd21]: groups = 7'd3;
      [7'd22 : 7'd32]: groups = 7'd2;
      default: groups = 7'd1;
    endcase
    return TileWidth'({groups, 5'd0});
  endfunction

  function automatic logic [SegmentWidth:0] row_segments(input logic [BlockCountWidth-1:0] blocks);
    logic [BlockCountWidth:0] rounded;
    rounded = {1'b0, blocks} + (BlockCountWidth + 1)'(BlocksPerSegment - 1);
    return (SegmentWidth + 1)'(rounded >> 2);
  endfunction

  // Descriptor fields
  logic [8:0] flags;
  logic order;
  agg_op_e agg_op;
  logic agg_op_bad;
  logic self_en;
  logic edge_weight_en;
  logic skip_en;
  logic relu_en;
  logic concentrated_only;
  logic out_bitmap_en;
  logic [FeatureWidth-1:0] d_in;
  logic [FeatureWidth-1:0] d_out;
  logic [15:0] d_in_field;
  logic [15:0] d_out_field;
  vertex_t vertex_count;
  vertex_t dst_first;
  vertex_t dst_count;
  vertex_t src_first;
  vertex_t src_count;
  logic [5:0] sample_limit;
  logic [5:0] threshold;
  logic [7:0] self_factor;
  logic [31:0] seed;
  logic [ScaleWidth-1:0] agg_scale;
  logic [ShiftWidth-1:0] agg_shift;
  logic [31:0] feat_stride;
  logic [31:0] out_stride;
  logic [31:0] inter_stride;
  logic [63:0] row_ptr_addr;
  logic [63:0] col_idx_addr;
  logic [63:0] edge_weight_addr;
  logic [63:0] feat_addr;
  logic [63:0] feat_bitmap_addr;
  logic [63:0] weight_addr;
  logic [63:0] bias_addr;
  logic [63:0] scale_addr;
  logic [63:0] out_addr;
  logic [63:0] out_bitmap_addr;
  logic [63:0] inter_addr;
  logic [63:0] inter_bitmap_addr;

  assign flags = desc_i[8:0];
  assign order = flags[0];
  assign agg_op = agg_op_e'(flags[2:1]);
  assign agg_op_bad = (flags[2:1] == 2'd3);
  assign self_en = flags[3];
  assign edge_weight_en = flags[4];
  assign skip_en = flags[5];
  assign relu_en = flags[6];
  assign concentrated_only = flags[7];
  assign out_bitmap_en = flags[8];
  assign d_in_field = desc_i[8*32'h04+:16];
  assign d_out_field = desc_i[8*32'h06+:16];
  assign d_in = d_in_field[FeatureWidth-1:0];
  assign d_out = d_out_field[FeatureWidth-1:0];
  assign vertex_count = desc_i[8*32'h08+:32];
  assign dst_first = desc_i[8*32'h0C+:32];
  assign dst_count = desc_i[8*32'h10+:32];
  assign src_first = desc_i[8*32'h14+:32];
  assign src_count = desc_i[8*32'h18+:32];
  assign sample_limit = desc_i[8*32'h1C+:6];
  assign threshold = desc_i[8*32'h1C+8+:6];
  assign self_factor = desc_i[8*32'h1C+16+:8];
  assign seed = desc_i[8*32'h20+:32];
  assign agg_scale = desc_i[8*32'h24+:ScaleWidth];
  assign agg_shift = desc_i[8*32'h24+16+:ShiftWidth];
  assign feat_stride = desc_i[8*32'h28+:32];
  assign out_stride = desc_i[8*32'h2C+:32];
  assign inter_stride = desc_i[8*32'h30+:32];
  assign row_ptr_addr = desc_i[8*32'h38+:64];
  assign col_idx_addr = desc_i[8*32'h40+:64];
  assign edge_weight_addr = desc_i[8*32'h48+:64];
  assign feat_addr = desc_i[8*32'h50+:64];
  assign feat_bitmap_addr = desc_i[8*32'h58+:64];
  assign weight_addr = desc_i[8*32'h60+:64];
  assign bias_addr = desc_i[8*32'h68+:64];
  assign scale_addr = desc_i[8*32'h70+:64];
  assign out_addr = desc_i[8*32'h78+:64];
  assign out_bitmap_addr = desc_i[8*32'h80+:64];
  assign inter_addr = desc_i[8*32'h88+:64];
  assign inter_bitmap_addr = desc_i[8*32'h90+:64];

  // Row geometry
  logic [BlockCountWidth-1:0] in_blocks;
  logic [BlockCountWidth-1:0] out_blocks;

  assign in_blocks  = row_blocks(d_in);
  assign out_blocks = row_blocks(d_out);

  // Validation, first stage: field checks
  logic bad_dims;
  logic bad_sample;
  logic bad_interval;
  logic bad_stride;
  logic bad_align;
  logic bad_high;
  logic [32:0] dst_end;
  logic [32:0] src_end;
  logic [31:0] in_row_bytes;
  logic [31:0] out_row_bytes;

  assign dst_end = {1'b0, dst_first} + {1'b0, dst_count};
  assign src_end = {1'b0, src_first} + {1'b0, src_count};
  assign in_row_bytes = {19'd0, in_blocks, 6'd0};
  assign out_row_bytes = {19'd0, out_blocks, 6'd0};

  always_comb begin
    bad_dims = (d_in_field[3:0] != 4'd0) || (d_in_field < 16'd16) || (d_in_field > 16'd4096)
        || (d_out_field[3:0] != 4'd0) || (d_out_field < 16'd16) || (d_out_field > 16'd1024);

    bad_sample = (sample_limit == '0) || (sample_limit > MaxLimit) || (threshold > MaxThreshold);

    bad_interval = (dst_count == '0) || (vertex_count > MaxVertices)
        || (dst_end > {1'b0, vertex_count});
    if (order) begin
      bad_interval = bad_interval || (src_count == '0) || (src_end > {1'b0, vertex_count});
    end

    bad_stride = (feat_stride[5:0] != 6'd0) || (feat_stride < in_row_bytes)
        || (out_stride[5:0] != 6'd0) || (out_stride < out_row_bytes);
    if (order) begin
      bad_stride = bad_stride || (inter_stride[5:0] != 6'd0) || (inter_stride < out_row_bytes);
    end

    bad_align = (feat_addr[5:0] != 6'd0) || (weight_addr[5:0] != 6'd0)
        || (bias_addr[5:0] != 6'd0) || (scale_addr[5:0] != 6'd0) || (out_addr[5:0] != 6'd0)
        || (row_ptr_addr[1:0] != 2'd0) || (col_idx_addr[1:0] != 2'd0);
    bad_high = (row_ptr_addr[63:40] != '0) || (col_idx_addr[63:40] != '0)
        || (feat_addr[63:40] != '0) || (weight_addr[63:40] != '0) || (bias_addr[63:40] != '0)
        || (scale_addr[63:40] != '0) || (out_addr[63:40] != '0);
    if (skip_en) begin
      bad_align = bad_align || (feat_bitmap_addr[2:0] != 3'd0);
      bad_high  = bad_high || (feat_bitmap_addr[63:40] != '0);
    end
    if (out_bitmap_en) begin
      bad_align = bad_align || (out_bitmap_addr[2:0] != 3'd0);
      bad_high  = bad_high || (out_bitmap_addr[63:40] != '0);
    end
    if (edge_weight_en) begin
      bad_high = bad_high || (edge_weight_addr[63:40] != '0);
    end
    if (order) begin
      bad_align = bad_align || (inter_addr[5:0] != 6'd0) || (inter_bitmap_addr[2:0] != 3'd0);
      bad_high  = bad_high || (inter_addr[63:40] != '0) || (inter_bitmap_addr[63:40] != '0);
    end
  end

  // Validation, second stage: one registered flag
  logic [5:0] bad_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bad_q <= '0;
    end else if (check_i) begin
      bad_q <= {agg_op_bad, bad_dims, bad_sample, bad_interval, bad_stride, bad_align || bad_high};
    end
  end

  assign invalid_o = |bad_q;
  assign combine_first_o = order;
  assign bias_addr_o = bias_addr[AddrWidth-1:0];
  assign bias_beats_o = 7'(d_out >> 4);

  // Main pass of an aggregate-first job
  always_comb begin
    main_cfg_o = '0;
    main_cfg_o.pass = PASS_MAIN;
    main_cfg_o.agg_op = agg_op;
    main_cfg_o.self_en = self_en;
    main_cfg_o.self_factor = self_factor;
    main_cfg_o.edge_weight_en = edge_weight_en;
    main_cfg_o.skip_en = skip_en;
    main_cfg_o.degree_zero = 1'b0;
    main_cfg_o.concentrated_only = concentrated_only;
    main_cfg_o.threshold = threshold;
    main_cfg_o.sample_limit = sample_limit;
    main_cfg_o.seed = seed;
    main_cfg_o.agg_scale = agg_scale;
    main_cfg_o.agg_shift = agg_shift;
    main_cfg_o.features = d_in;
    main_cfg_o.blocks_per_row = in_blocks;
    main_cfg_o.segments_per_row = row_segments(in_blocks);
    main_cfg_o.tile_vertices = tile_size(in_blocks);
    main_cfg_o.first = dst_first;
    main_cfg_o.count = dst_count;
    main_cfg_o.vertex_count = vertex_count;
    main_cfg_o.row_ptr_addr = row_ptr_addr[AddrWidth-1:0];
    main_cfg_o.col_idx_addr = col_idx_addr[AddrWidth-1:0];
    main_cfg_o.edge_weight_addr = edge_weight_addr[AddrWidth-1:0];
    main_cfg_o.feat_addr = feat_addr[AddrWidth-1:0];
    main_cfg_o.feat_stride = feat_stride;
    main_cfg_o.feat_bitmap_addr = feat_bitmap_addr[AddrWidth-1:0];
    main_cfg_o.comb_mode = COMB_ARRAY;
    main_cfg_o.relu_en = relu_en;
    main_cfg_o.outputs = d_out[OutputWidth:0];
    main_cfg_o.weight_addr = weight_addr[AddrWidth-1:0];
    main_cfg_o.bias_addr = bias_addr[AddrWidth-1:0];
    main_cfg_o.scale_addr = scale_addr[AddrWidth-1:0];
    main_cfg_o.out_addr = out_addr[AddrWidth-1:0];
    main_cfg_o.out_stride = out_stride;
    main_cfg_o.out_bitmap_en = out_bitmap_en;
    main_cfg_o.out_bitmap_addr = out_bitmap_addr[AddrWidth-1:0];
  end

  // Transform pass: rows pass aggregation unchanged and are combined without bias or ReLU
  always_comb begin
    transform_cfg_o = main_cfg_o;
    transform_cfg_o.pass = PASS_TRANSFORM;
    transform_cfg_o.agg_op = AGG_SUM;
    transform_cfg_o.self_en = 1'b1;
    transform_cfg_o.self_factor = 8'd128;
    transform_cfg_o.edge_weight_en = 1'b0;
    transform_cfg_o.degree_zero = 1'b1;
    transform_cfg_o.concentrated_only = 1'b1;
    transform_cfg_o.agg_scale = ScaleWidth'(1);
    transform_cfg_o.agg_shift = ShiftWidth'(7);
    transform_cfg_o.first = src_first;
    transform_cfg_o.count = src_count;
    transform_cfg_o.comb_mode = COMB_ARRAY_PLAIN;
    transform_cfg_o.relu_en = 1'b0;
    transform_cfg_o.out_addr = inter_addr[AddrWidth-1:0];
    transform_cfg_o.out_stride = inter_stride;
    transform_cfg_o.out_bitmap_en = 1'b1;
    transform_cfg_o.out_bitmap_addr = inter_bitmap_addr[AddrWidth-1:0];
  end

  // Aggregate pass: intermediate rows aggregated with bias and ReLU, array bypassed
  always_comb begin
    aggregate_cfg_o = main_cfg_o;
    aggregate_cfg_o.pass = PASS_AGGREGATE;
    aggregate_cfg_o.simd_bias_en = 1'b1;
    aggregate_cfg_o.simd_relu_en = relu_en;
    aggregate_cfg_o.features = d_out;
    aggregate_cfg_o.blocks_per_row = out_blocks;
    aggregate_cfg_o.segments_per_row = row_segments(out_blocks);
    aggregate_cfg_o.tile_vertices = tile_size(out_blocks);
    aggregate_cfg_o.feat_addr = inter_addr[AddrWidth-1:0];
    aggregate_cfg_o.feat_stride = inter_stride;
    aggregate_cfg_o.feat_bitmap_addr = inter_bitmap_addr[AddrWidth-1:0];
    aggregate_cfg_o.comb_mode = COMB_BYPASS;
    aggregate_cfg_o.relu_en = 1'b0;
  end

endmodule
