// Subgraph fetch line planning

module gna_subgraph_fetch_plan
  import gna_pkg::*;
  import gna_subgraph_pkg::*;
#(
    localparam int unsigned Streams = 2,
    localparam int unsigned LineWidth = AddrWidth - $clog2(BeatBytes),
    localparam int unsigned SlotWidth = 5,
    localparam int unsigned EntryIndexWidth = $clog2(MaxFanout),
    localparam int unsigned RecordAddrWidth = SlotWidth + EntryIndexWidth,
    localparam int unsigned BurstBeatsWidth = 2,
    localparam int unsigned KindWidth = 2
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             clear_i,
    input  addr_t                                            col_idx_addr_i,
    input  addr_t                                            edge_weight_addr_i,
    input  logic                                             weights_i,
    // Sampler items
    input  logic                                             item_valid_i,
    output logic                                             item_ready_o,
    input  logic                                             item_head_i,
    input  logic                                             item_last_i,
    input  logic  [    DegreeWidth-1:0]                      item_count_i,
    input  logic  [               31:0]                      item_position_i,
    // Frontier item of the next head
    input  logic                                             front_valid_i,
    output logic                                             front_pop_o,
    input  logic  [      KindWidth-1:0]                      front_kind_i,
    input  hop_t                                             front_hop_i,
    input  logic  [               31:0]                      front_word_i,
    input  logic  [  PositionWidth-1:0]                      front_position_i,
    // Record slots
    input  logic                                             slot_free_i,
    output logic                                             slot_alloc_o,
    output logic  [      SlotWidth-1:0]                      slot_o,
    output logic  [        Streams-1:0]                      open_o,
    // Entry writes
    output logic                                             entry_we_o,
    output logic  [RecordAddrWidth-1:0]                      entry_addr_o,
    output logic  [               31:0]                      entry_position_o,
    output logic  [BurstBeatsWidth+3:0]                      index_info_o,
    output logic  [BurstBeatsWidth+5:0]                      weight_info_o,
    // Bursts of both streams, index lines in 0 and weight lines in 1
    output logic  [        Streams-1:0]                      burst_valid_o,
    input  logic  [        Streams-1:0]                      burst_full_i,
    output logic  [        Streams-1:0][      LineWidth-1:0] burst_line_o,
    output logic  [        Streams-1:0][BurstBeatsWidth-1:0] burst_beats_m1_o,
    output logic  [        Streams-1:0][EntryIndexWidth-1:0] burst_first_o,
    output logic  [        Streams-1:0][EntryIndexWidth-1:0] burst_last_o,
    output logic  [      SlotWidth-1:0]                      burst_slot_o,
    output hop_t                                             burst_hop_o,
    // Rows in table order
    output logic                                             retire_push_o,
    input  logic                                             retire_full_i,
    output logic  [      KindWidth-1:0]                      retire_kind_o,
    output hop_t                                             retire_hop_o,
    output logic  [               31:0]                      retire_word_o,
    output logic  [  PositionWidth-1:0]                      retire_position_o,
    output logic  [      SlotWidth-1:0]                      retire_slot_o,
    output logic  [    DegreeWidth-1:0]                      retire_count_o,
    output logic                                             idle_o
);

  // A sampled vertex arrives as an empty row and becomes a record when its count is not zero
  localparam logic [KindWidth-1:0] KindEmpty = 2'd2;
  localparam logic [KindWidth-1:0] KindRecord = 2'd3;
  localparam logic [BurstBeatsWidth-1:0] LastBeat = '1;

  // Address stage
  logic                                             stage_valid_q;
  logic                                             stage_head_q;
  logic                                             stage_last_q;
  logic  [    DegreeWidth-1:0]                      stage_count_q;
  logic  [               31:0]                      stage_position_q;
  addr_t [        Streams-1:0]                      stage_addr_q;
  logic                                             take;
  logic                                             stage_ready;

  // Vertex state
  logic  [      SlotWidth-1:0]                      alloc_q;
  logic  [      SlotWidth-1:0]                      slot_q;
  hop_t                                             hop_q;
  logic  [    DegreeWidth-1:0]                      count_q;
  logic  [EntryIndexWidth-1:0]                      entry_q;
  logic                                             flush_q;

  // Open burst of each stream
  logic  [        Streams-1:0]                      open_q;
  logic  [        Streams-1:0][      LineWidth-1:0] first_line_q;
  logic  [        Streams-1:0][      LineWidth-1:0] line_q;
  logic  [        Streams-1:0][      LineWidth-1:0] line_next_q;
  logic  [        Streams-1:0][BurstBeatsWidth-1:0] beats_m1_q;
  logic  [        Streams-1:0][EntryIndexWidth-1:0] first_q;
  logic  [        Streams-1:0][EntryIndexWidth-1:0] last_q;

  logic  [        Streams-1:0]                      active;
  logic  [        Streams-1:0][      LineWidth-1:0] line;
  logic  [        Streams-1:0]                      same;
  logic  [        Streams-1:0]                      extend;
  logic  [        Streams-1:0]                      close;
  logic  [        Streams-1:0]                      open_new;
  logic  [        Streams-1:0][BurstBeatsWidth-1:0] beat;
  logic                                             queues_ok;
  logic                                             flush_now;
  logic                                             is_record;
  logic                                             head_ok;
  logic                                             entry_ok;
  logic                                             take_head;
  logic                                             take_entry;
  logic  [      KindWidth-1:0]                      head_kind;

  // Load the address stage
  assign stage_ready  = !stage_valid_q || take;
  assign item_ready_o = stage_ready && !clear_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      stage_valid_q <= 1'b0;
    end else if (stage_ready) begin
      stage_valid_q <= item_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (item_valid_i && item_ready_o) begin
      stage_head_q     <= item_head_i;
      stage_last_q     <= item_last_i;
      stage_count_q    <= item_count_i;
      stage_position_q <= item_position_i;
      stage_addr_q[0]  <= col_idx_addr_i + AddrWidth'({item_position_i, 2'b00});
      stage_addr_q[1]  <= edge_weight_addr_i + AddrWidth'(item_position_i);
    end
  end

  // Decide what the stage item needs
  assign queues_ok = (burst_full_i == '0);
  assign flush_now = flush_q && queues_ok;
  assign is_record = (front_kind_i == KindEmpty) && (stage_count_q != '0);

  always_comb begin
    head_kind = front_kind_i;
    if (is_record) begin
      head_kind = KindRecord;
    end
  end

  assign head_ok = front_valid_i && (is_record ? slot_free_i : !retire_full_i);
  assign entry_ok = queues_ok && (!stage_last_q || !retire_full_i);
  assign take_head = stage_valid_q && stage_head_q && !clear_i && (!flush_q || queues_ok) && head_ok;
  assign take_entry = stage_valid_q && !stage_head_q && !clear_i && entry_ok;
  assign take = take_head || take_entry;

  // Place each line against the open burst of its stream
  assign active = {weights_i, 1'b1};

  for (genvar s = 0; s < Streams; s++) begin : g_stream
    assign line[s] = stage_addr_q[s][AddrWidth-1-:LineWidth];
    assign same[s] = open_q[s] && (line[s] == line_q[s]);
    assign extend[s] = open_q[s] && (line[s] == line_next_q[s]) && (beats_m1_q[s] != LastBeat);
    assign close[s] = open_q[s] && !same[s] && !extend[s];
    assign open_new[s] = active[s] && (!open_q[s] || close[s]);

    always_comb begin
      beat[s] = '0;
      if (same[s]) begin
        beat[s] = beats_m1_q[s];
      end else if (extend[s]) begin
        beat[s] = beats_m1_q[s] + 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni || clear_i) begin
        open_q[s] <= 1'b0;
      end else if (take_entry && open_new[s]) begin
        open_q[s] <= 1'b1;
      end else if (flush_now) begin
        open_q[s] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (take_entry && active[s]) begin
        last_q[s] <= entry_q;
        if (open_new[s]) begin
          first_line_q[s] <= line[s];
          line_q[s]       <= line[s];
          line_next_q[s]  <= line[s] + 1'b1;
          beats_m1_q[s]   <= '0;
          first_q[s]      <= entry_q;
        end else if (extend[s]) begin
          line_q[s]      <= line[s];
          line_next_q[s] <= line[s] + 1'b1;
          beats_m1_q[s]  <= beats_m1_q[s] + 1'b1;
        end
      end
    end

    assign burst_valid_o[s] = (take_entry && close[s]) || (flush_now && open_q[s]);
    assign burst_line_o[s] = first_line_q[s];
    assign burst_beats_m1_o[s] = beats_m1_q[s];
    assign burst_first_o[s] = first_q[s];
    assign burst_last_o[s] = last_q[s];
  end

  assign burst_slot_o = slot_q;
  assign burst_hop_o  = hop_q;
  assign open_o       = take_entry ? open_new : '0;

  // Track the vertex and its slot
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      alloc_q <= '0;
      flush_q <= 1'b0;
    end else begin
      if (take_head && is_record) begin
        alloc_q <= alloc_q + 1'b1;
      end
      if (take_entry && stage_last_q) begin
        flush_q <= 1'b1;
      end else if (flush_now) begin
        flush_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_head) begin
      slot_q  <= alloc_q;
      hop_q   <= front_hop_i;
      count_q <= stage_count_q;
      entry_q <= '0;
    end else if (take_entry) begin
      entry_q <= entry_q + 1'b1;
    end
  end

  assign front_pop_o       = take_head;
  assign slot_alloc_o      = take_head && is_record;
  assign slot_o            = alloc_q;

  // Write the position and where each line holds it
  assign entry_we_o        = take_entry;
  assign entry_addr_o      = {slot_q, entry_q};
  assign entry_position_o  = stage_position_q;
  assign index_info_o      = {beat[0], stage_addr_q[0][5:2]};
  assign weight_info_o     = {beat[1], stage_addr_q[1][5:0]};

  // Queue rows, a record once its last position is placed
  assign retire_push_o     = (take_head && !is_record) || (take_entry && stage_last_q);
  assign retire_kind_o     = take_entry ? KindRecord : head_kind;
  assign retire_hop_o      = take_entry ? hop_q : front_hop_i;
  assign retire_word_o     = front_word_i;
  assign retire_position_o = front_position_i;
  assign retire_slot_o     = slot_q;
  assign retire_count_o    = count_q;

  assign idle_o            = !stage_valid_q && !flush_q && (open_q == '0);

endmodule
