// Subgraph descriptor decode and validation

module gna_subgraph_cmd_decode
  import gna_pkg::*;
  import gna_subgraph_pkg::*;
  import gna_subgraph_regs_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    // Descriptor beats as they return
    input  logic          beat_valid_i,
    input  logic          beat_index_i,
    input  beat_t         beat_i,
    // One cycle once both beats are in: check the fields
    input  logic          check_i,
    output logic          invalid_o,
    output batch_config_t cfg_o
);

  localparam int unsigned WordsPerBeat = BeatWidth / 32;

  typedef logic [SgDescWords-1:0][31:0] words_t;

  // Descriptor words, beat 0 whole and beat 1 below the status record
  words_t words_q;

  always_ff @(posedge clk_i) begin
    if (beat_valid_i && !beat_index_i) begin
      words_q[WordsPerBeat-1:0] <= beat_i;
    end
    if (beat_valid_i && beat_index_i) begin
      words_q[SgDescWords-1:WordsPerBeat] <= beat_i[(SgDescWords-WordsPerBeat)*32-1:0];
    end
  end

  // Address field: bits 39:8 of a byte address
  function automatic addr_t field_addr(input logic [31:0] word);
    return {word, SgAddrShift'(0)};
  endfunction

  // Batch configuration
  batch_config_t cfg;
  logic [31:0] vertex_count;

  assign vertex_count = words_q[SgWordVertexCount];

  always_comb begin
    cfg = '0;
    cfg.hops = words_q[SgWordControl][1:0];
    cfg.edge_weight_en = words_q[SgWordControl][4];
    cfg.seed_count = words_q[SgWordSizes][SeedCountWidth-1:0];
    cfg.vertex_capacity = words_q[SgWordSizes][16+:VertexCountWidth];
    cfg.vertex_count = vertex_count[GraphCountWidth-1:0];
    cfg.seed_list_addr = field_addr(words_q[SgWordSeedList]);
    cfg.row_ptr_addr = field_addr(words_q[SgWordRowPtr]);
    cfg.col_idx_addr = field_addr(words_q[SgWordColIdx]);
    cfg.edge_weight_addr = field_addr(words_q[SgWordEdgeWeight]);
    cfg.seed_map_addr = field_addr(words_q[SgWordSeedMap]);
    cfg.vertex_list_addr = field_addr(words_q[SgWordVertexList]);
    for (int unsigned hop = 0; hop < MaxHops; hop++) begin
      cfg.hop[hop].sample_seed = words_q[SgWordHopBase+SgHopWords*hop];
      cfg.hop[hop].fanout = words_q[SgWordHopBase+SgHopWords*hop+1][FanoutWidth-1:0];
      cfg.hop[hop].edge_capacity = words_q[SgWordHopBase+SgHopWords*hop+1][8+:EdgeCountWidth];
      cfg.hop[hop].row_ptr_addr = field_addr(words_q[SgWordHopBase+SgHopWords*hop+2]);
      cfg.hop[hop].col_idx_addr = field_addr(words_q[SgWordHopBase+SgHopWords*hop+3]);
      cfg.hop[hop].edge_weight_addr = field_addr(words_q[SgWordHopBase+SgHopWords*hop+4]);
    end
  end

  // Field checks
  logic [MaxHops-1:0] hop_bad;
  logic invalid;

  always_comb begin
    for (int unsigned hop = 0; hop < MaxHops; hop++) begin
      hop_bad[hop] = (hop < 32'(cfg.hops))
          && ((cfg.hop[hop].fanout == '0) || (cfg.hop[hop].fanout > FanoutWidth'(MaxFanout))
          || (cfg.hop[hop].edge_capacity > SgMaxEdges));
    end
    invalid = (cfg.hops == '0)
        || (cfg.seed_count == '0) || (cfg.seed_count > SeedCountWidth'(MaxSeeds))
        || (cfg.vertex_capacity == '0)
        || (cfg.vertex_capacity > VertexCountWidth'(MaxVertices))
        || (vertex_count == '0) || (vertex_count > SgMaxVertexCount)
        || (|hop_bad);
  end

  // Hold the configuration and the verdict while the batch runs
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      invalid_o <= 1'b0;
    end else if (check_i) begin
      invalid_o <= invalid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_i) begin
      cfg_o <= cfg;
    end
  end

  // Bits that no field names
  logic unused_words;
  assign unused_words = ^words_q;

endmodule
