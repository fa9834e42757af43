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
    input  logic                               win_hit_i,
    input  logic                               win_miss_i,
    input  logic                               job_done_i,
    input  logic                               tile_done_i,
    output logic       [NumCounters-1:0][31:0] count_o
);

  logic [NumCounters-1:0][31:0] count_q;
  logic [NumCounters-1:0][31:0] increment;

  // Increment of each counter this cycle
  always_comb begin
    increment = '0;
    increment[CNT_AGG_CYCLES] = 32'(agg_busy_i);
    increment[CNT_COMB_CYCLES] = 32'(comb_busy_i);
    increment[CNT_LANE_BUSY] = 32'(lanes_active_i);
    increment[CNT_RD_BUSY] = 32'(rd_beat_i);
    increment[CNT_RD_DESC] = (rd_beat_i && rd_client_i == RD_DESC) ? 32'd64 : 32'd0;
    increment[CNT_RD_EDGE] = (rd_beat_i && rd_client_i == RD_EDGE) ? 32'd64 : 32'd0;
    increment[CNT_RD_GATHER] = (rd_beat_i && rd_client_i == RD_GATHER) ? 32'd64 : 32'd0;
    increment[CNT_RD_WEIGHT] = (rd_beat_i && rd_client_i == RD_WEIGHT) ? 32'd64 : 32'd0;
    increment[CNT_WR_BYTES] = wr_beat_i ? 32'd64 : 32'd0;
    increment[CNT_ARRAY_CYCLES] = 32'(array_en_i);
    increment[CNT_MAC_CYCLES] = 32'(mac_i);
    increment[CNT_WIN_HITS] = 32'(win_hit_i);
    increment[CNT_WIN_MISSES] = 32'(win_miss_i);
    increment[CNT_JOBS] = 32'(job_done_i);
    increment[CNT_TILES] = 32'(tile_done_i);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      count_q <= '0;
    end else begin
      for (int unsigned index = 0; index < NumCounters; index++) begin
        if (increment[index] != '0) begin
          count_q[index] <= count_q[index] + increment[index];
        end
      end
    end
  end

  assign count_o = count_q;

endmodule
