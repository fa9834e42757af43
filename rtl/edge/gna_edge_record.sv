// Record reorder buffer

module gna_edge_record
  import gna_pkg::*;
#(
    parameter  int unsigned RobDepth    = 256,
    parameter  int unsigned FillSlots   = 32,
    localparam int unsigned RobPtrWidth = $clog2(RobDepth) + 1,
    localparam int unsigned FillWidth   = $clog2(FillSlots)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clear_i,
    input  logic                          halt_i,
    // Resolved entries in record order
    input  logic                          entry_valid_i,
    input  logic                          entry_head_i,
    input  logic                          entry_last_i,
    input  logic        [DegreeWidth-1:0] entry_count_i,
    input  vertex_t                       entry_vertex_i,
    input  logic signed [            7:0] entry_weight_i,
    input  bitmap_t                       entry_bitmap_i,
    input  logic                          entry_fill_i,
    input  logic        [  FillWidth-1:0] entry_fill_slot_i,
    input  logic        [            2:0] entry_fill_word_i,
    output logic        [RobPtrWidth-1:0] retire_ptr_o,
    // Fill buffer access
    output logic        [  FillWidth-1:0] fill_query_slot_o,
    input  logic                          fill_query_returned_i,
    output logic        [  FillWidth-1:0] fill_take_slot_o,
    input  logic                          fill_take_returned_i,
    output logic                          fill_read_o,
    output logic        [  FillWidth-1:0] fill_read_slot_o,
    input  beat_t                         fill_read_data_i,
    // Records
    output logic                          rec_valid_o,
    input  logic                          rec_ready_i,
    output logic                          rec_head_o,
    output vertex_t                       rec_vertex_o,
    output logic        [DegreeWidth-1:0] rec_degree_o,
    output logic signed [            7:0] rec_weight_o,
    output bitmap_t                       rec_bitmap_o,
    output logic                          rec_last_o,
    output logic                          busy_o
);

  localparam int unsigned RobAddrWidth = RobPtrWidth - 1;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);

  typedef struct packed {
    logic                   head;
    logic                   last;
    logic [DegreeWidth-1:0] count;
    vertex_t                vertex;
    logic signed [7:0]      weight;
    bitmap_t                bitmap;
    logic                   fill;
    logic [FillWidth-1:0]   fill_slot;
    logic [2:0]             fill_word;
  } entry_t;

  typedef struct packed {
    logic                   head;
    vertex_t                vertex;
    logic [DegreeWidth-1:0] degree;
    logic signed [7:0]      weight;
    bitmap_t                bitmap;
    logic                   last;
  } record_t;

  localparam int unsigned EntryWidth = $bits(entry_t);
  localparam int unsigned RecordWidth = $bits(record_t);

  logic [RobPtrWidth-1:0] write_ptr_q;
  logic [RobPtrWidth-1:0] read_ptr_q;
  entry_t write_entry;
  entry_t t0_entry;
  logic t0_valid_q;
  logic t0_load;
  logic t1_take;
  entry_t t1_entry;
  logic t1_valid_q;
  logic t1_ready_q;
  logic t1_fire;
  logic credit;
  logic t2_valid_q;
  record_t t2_base_q;
  logic t2_fill_q;
  logic [2:0] t2_word_q;
  record_t t2_record;
  record_t out_record;
  logic unused_full;
  logic out_empty;
  logic [OutCountWidth-1:0] out_count;

  // Store resolved entries in order
  assign write_entry = '{
          head: entry_head_i,
          last: entry_last_i,
          count: entry_count_i,
          vertex: entry_vertex_i,
          weight: entry_weight_i,
          bitmap: entry_bitmap_i,
          fill: entry_fill_i,
          fill_slot: entry_fill_slot_i,
          fill_word: entry_fill_word_i
      };

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      write_ptr_q <= '0;
    end else if (entry_valid_i) begin
      write_ptr_q <= write_ptr_q + 1'b1;
    end
  end

  gna_ram_1r1w #(
      .Depth(RobDepth),
      .Width(EntryWidth)
  ) u_entries (
      .clk_i  (clk_i),
      .we_i   (entry_valid_i),
      .waddr_i(write_ptr_q[RobAddrWidth-1:0]),
      .wdata_i(write_entry),
      .re_i   (t0_load),
      .raddr_i(read_ptr_q[RobAddrWidth-1:0]),
      .rdata_o(t0_entry)
  );

  // Copy the head entry out of the RAM so that its checks start from registers
  assign t1_take = t0_valid_q && (!t1_valid_q || t1_fire);
  assign t0_load = (!t0_valid_q || t1_take) && (read_ptr_q != write_ptr_q) && !halt_i;
  assign retire_ptr_o = read_ptr_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      read_ptr_q <= '0;
      t0_valid_q <= 1'b0;
      t1_valid_q <= 1'b0;
      t2_valid_q <= 1'b0;
    end else begin
      if (t0_load) begin
        read_ptr_q <= read_ptr_q + 1'b1;
        t0_valid_q <= 1'b1;
      end else if (t1_take) begin
        t0_valid_q <= 1'b0;
      end
      if (t1_take) begin
        t1_valid_q <= 1'b1;
      end else if (t1_fire) begin
        t1_valid_q <= 1'b0;
      end
      t2_valid_q <= t1_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t1_take) begin
      t1_entry <= t0_entry;
    end
  end

  // Register whether the head entry's line fill is back. A fill that returns while the entry
  // waits is seen a cycle late, which keeps the slot lookup off the retire path.
  assign fill_take_slot_o  = t0_entry.fill_slot;
  assign fill_query_slot_o = t1_entry.fill_slot;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      t1_ready_q <= 1'b0;
    end else if (t1_take) begin
      t1_ready_q <= !t0_entry.fill || fill_take_returned_i;
    end else begin
      t1_ready_q <= !t1_entry.fill || fill_query_returned_i;
    end
  end

  // Retire the head entry once its line fill is back
  assign credit = (32'(out_count) + 32'(t2_valid_q)) < OutDepth;
  assign t1_fire = t1_valid_q && t1_ready_q && credit && !halt_i;
  assign fill_read_o = t1_fire && t1_entry.fill;
  assign fill_read_slot_o = t1_entry.fill_slot;

  always_ff @(posedge clk_i) begin
    if (t1_fire) begin
      t2_base_q <= '{
          head: t1_entry.head,
          vertex: t1_entry.vertex,
          degree: t1_entry.count,
          weight: t1_entry.weight,
          bitmap: t1_entry.bitmap,
          last: t1_entry.last
      };
      t2_fill_q <= t1_entry.fill;
      t2_word_q <= t1_entry.fill_word;
    end
  end

  // Take the bitmap from the fill buffer where needed
  always_comb begin
    t2_record = t2_base_q;
    if (t2_fill_q) begin
      t2_record.bitmap = fill_read_data_i[64*t2_word_q+:64];
    end
  end

  gna_fifo #(
      .Width(RecordWidth),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(clear_i),
      .push_i (t2_valid_q),
      .wdata_i(t2_record),
      .full_o (unused_full),
      .pop_i  (rec_ready_i && !out_empty),
      .rdata_o(out_record),
      .empty_o(out_empty),
      .count_o(out_count)
  );

  assign rec_valid_o = !out_empty;
  assign rec_head_o = out_record.head;
  assign rec_vertex_o = out_record.vertex;
  assign rec_degree_o = out_record.degree;
  assign rec_weight_o = out_record.weight;
  assign rec_bitmap_o = out_record.bitmap;
  assign rec_last_o = out_record.last;

  assign busy_o = (read_ptr_q != write_ptr_q) || t0_valid_q || t1_valid_q || t2_valid_q || !out_empty;

endmodule
