// Skew buffers feeding the array rows and columns

module gna_comb_skew
  import gna_pkg::*;
#(
    parameter int unsigned Dim = ArrayDim,
    localparam int unsigned RowWidth = $clog2(Dim),
    localparam int unsigned CountWidth = $clog2(Dim + 1)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        flush_i,
    // Feed step of row 0, features k of the group
    input  logic                        feed_valid_i,
    input  logic                        feed_first_i,
    input  logic                        feed_last_i,
    input  logic  [           5:0]      feed_byte_i,
    input  logic  [CountWidth-1:0]      feed_count_i,
    // Weight word of the same step, one cycle later
    input  logic  [       Dim-1:0][7:0] weight_i,
    // Block prefetch from the ABC
    input  logic                        reserve_i,
    input  logic  [  RowWidth-1:0]      reserve_row_i,
    input  logic                        fill_i,
    input  logic  [  RowWidth-1:0]      fill_row_i,
    input  beat_t                       fill_data_i,
    output logic  [       Dim-1:0]      busy_o,
    output logic                        row0_ready_o,
    output logic                        underrun_o,
    // Array inputs
    output logic  [       Dim-1:0]      row_valid_o,
    output logic  [       Dim-1:0]      row_first_o,
    output logic  [       Dim-1:0]      row_last_o,
    output logic  [       Dim-1:0][7:0] row_feature_o,
    output logic  [       Dim-1:0][7:0] col_weight_o
);

  typedef struct packed {
    logic                  valid;
    logic                  first;
    logic                  last;
    logic [5:0]            byte_index;
    logic [CountWidth-1:0] count;
  } step_t;

  step_t [Dim-1:0] step_q;
  logic  [Dim-1:0] busy_q;
  logic  [Dim-1:0] ready_q;
  logic  [Dim-1:0] take;
  logic  [Dim-1:0] active;
  beat_t [Dim-1:0] next_q;
  beat_t [Dim-1:0] block_q;

  // Delay the row control by one cycle per row
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      step_q <= '0;
    end else begin
      step_q[0].valid      <= feed_valid_i;
      step_q[0].first      <= feed_first_i;
      step_q[0].last       <= feed_last_i;
      step_q[0].byte_index <= feed_byte_i;
      step_q[0].count      <= feed_count_i;
      for (int r = 1; r < Dim; r++) begin
        step_q[r] <= step_q[r-1];
      end
    end
  end

  for (genvar r = 0; r < Dim; r++) begin : g_row
    assign active[r] = step_q[r].valid && (CountWidth'(r) < step_q[r].count);
    assign take[r]   = active[r] && (step_q[r].byte_index == '0);

    // Track the prefetched block
    always_ff @(posedge clk_i) begin
      if (!rst_ni || flush_i) begin
        busy_q[r]  <= 1'b0;
        ready_q[r] <= 1'b0;
      end else begin
        if (reserve_i && (reserve_row_i == RowWidth'(r))) begin
          busy_q[r] <= 1'b1;
        end else if (take[r]) begin
          busy_q[r] <= 1'b0;
        end
        if (fill_i && (fill_row_i == RowWidth'(r))) begin
          ready_q[r] <= 1'b1;
        end else if (take[r]) begin
          ready_q[r] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (fill_i && (fill_row_i == RowWidth'(r))) begin
        next_q[r] <= fill_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (take[r]) begin
        block_q[r] <= next_q[r];
      end
    end

    // Select the feature byte for the array
    always_ff @(posedge clk_i) begin
      if (!rst_ni || flush_i) begin
        row_valid_o[r] <= 1'b0;
        row_first_o[r] <= 1'b0;
        row_last_o[r]  <= 1'b0;
      end else begin
        row_valid_o[r] <= active[r];
        row_first_o[r] <= active[r] && step_q[r].first;
        row_last_o[r]  <= active[r] && step_q[r].last;
      end
    end

    always_ff @(posedge clk_i) begin
      if (active[r]) begin
        row_feature_o[r] <= take[r] ? next_q[r][7:0] : block_q[r][8*step_q[r].byte_index+:8];
      end
    end
  end

  // Delay the weight bytes by one cycle per column
  for (genvar c = 0; c < Dim; c++) begin : g_col
    logic [c:0][7:0] weight_q;

    always_ff @(posedge clk_i) begin
      if (step_q[0].valid) begin
        weight_q[0] <= weight_i[c];
      end
      for (int i = 1; i <= c; i++) begin
        if (step_q[i].valid) begin
          weight_q[i] <= weight_q[i-1];
        end
      end
    end

    assign col_weight_o[c] = weight_q[c];
  end

  assign busy_o       = busy_q;
  assign row0_ready_o = ready_q[0];
  assign underrun_o   = |(take & ~ready_q);

endmodule
