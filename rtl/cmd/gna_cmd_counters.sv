// Performance counters

module gna_cmd_counters
  import gna_pkg::*;
  import gna_cmd_regs_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               clear_i,
    input  logic                               agg_busy_i,
    input  logic                               comb_busy_i,
    input  logic       [            8:0]       lanes_active_i,
    input  logic                               rd_beat_i,
    input  rd_client_e                         rd_client_i,
    input  logic                               wr_beat_i,
    input  logic                               array_en_i,
    input  logic                               mac_i,
    input  logic                               weight_wait_i,
    input  logic                               win_hit_i,
    input  logic                               win_miss_i,
    input  logic                               job_done_i,
    input  logic                               tile_done_i,
    output logic       [NumCounters-1:0][31:0] count_o
);

  logic [NumCounters-1:0][31:0] count_q;
  logic [NumCounters-1:0][31:0] increment;
  logic clear_q;
  logic agg_busy_q;
  logic comb_busy_q;
  logic [8:0] lanes_active_q;
  logic rd_beat_q;
  rd_client_e rd_client_q;
  logic wr_beat_q;
  logic array_en_q;
  logic mac_q;
  logic weight_wait_q;
  logic win_hit_q;
  logic win_miss_q;
  logic job_done_q;
  logic tile_done_q;

  // Register the events, which arrive late from other units
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      clear_q        <= 1'b0;
      agg_busy_q     <= 1'b0;
      comb_busy_q    <= 1'b0;
      lanes_active_q <= '0;
      rd_beat_q      <= 1'b0;
      rd_client_q    <= RD_DESC;
      wr_beat_q      <= 1'b0;
      array_en_q     <= 1'b0;
      mac_q          <= 1'b0;
      weight_wait_q  <= 1'b0;
      win_hit_q      <= 1'b0;
      win_miss_q     <= 1'b0;
      job_done_q     <= 1'b0;
      tile_done_q    <= 1'b0;
    end else begin
      clear_q        <= clear_i;
      agg_busy_q     <= agg_busy_i;
      comb_busy_q    <= comb_busy_i;
      lanes_active_q <= lanes_active_i;
      rd_beat_q      <= rd_beat_i;
      rd_client_q    <= rd_client_i;
      wr_beat_q      <= wr_beat_i;
      array_en_q     <= array_en_i;
      mac_q          <= mac_i;
      weight_wait_q  <= weight_wait_i;
      win_hit_q      <= win_hit_i;
      win_miss_q     <= win_miss_i;
      job_done_q     <= job_done_i;
      tile_done_q    <= tile_done_i;
    end
  end

  // Increment of each counter this cycle
  always_comb begin
    increment = '0;
    increment[CNT_AGG_CYCLES] = 32'(agg_busy_q);
    increment[CNT_COMB_CYCLES] = 32'(comb_busy_q);
    increment[CNT_LANE_BUSY] = 32'(lanes_active_q);
    increment[CNT_RD_BUSY] = 32'(rd_beat_q);
    increment[CNT_RD_DESC] = (rd_beat_q && rd_client_q == RD_DESC) ? 32'd64 : 32'd0;
    increment[CNT_RD_EDGE] = (rd_beat_q && rd_client_q == RD_EDGE) ? 32'd64 : 32'd0;
    increment[CNT_RD_GATHER] = (rd_beat_q && rd_client_q == RD_GATHER) ? 32'd64 : 32'd0;
    increment[CNT_RD_WEIGHT] = (rd_beat_q && rd_client_q == RD_WEIGHT) ? 32'd64 : 32'd0;
    increment[CNT_WR_BYTES] = wr_beat_q ? 32'd64 : 32'd0;
    increment[CNT_ARRAY_CYCLES] = 32'(array_en_q);
    increment[CNT_MAC_CYCLES] = 32'(mac_q);
    increment[CNT_WIN_HITS] = 32'(win_hit_q);
    increment[CNT_WIN_MISSES] = 32'(win_miss_q);
    increment[CNT_JOBS] = 32'(job_done_q);
    increment[CNT_TILES] = 32'(tile_done_q);
    increment[CNT_WEIGHT_WAIT] = 32'(weight_wait_q);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_q) begin
      count_q <= '0;
    end else begin
      for (int unsigned index = 0; index < NumCounters; index++) begin
        if (increment[index] != '0) begin
          count_q[index] <= count_q[index] + increment[index];
        end
      end
    end
  end

  // Read zero while the clear is pending. The transfer after a CLEAR_COUNTERS
  // write takes its read data before count_q is cleared, which waits for the
  // next edge of the gated clock.
  assign count_o = clear_q ? '0 : count_q;

endmodule
