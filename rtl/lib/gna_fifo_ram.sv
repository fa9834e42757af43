// FIFO held in a two-port RAM

module gna_fifo_ram #(
    parameter int unsigned Width = 512,
    parameter int unsigned Depth = 64,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  push_i,
    input  logic [     Width-1:0] wdata_i,
    output logic                  full_o,
    input  logic                  pop_i,
    output logic [     Width-1:0] rdata_o,
    output logic                  empty_o,
    output logic [CountWidth-1:0] count_o
);

  // Keep three entries ahead of the RAM in flip-flops. Two would cover the read
  // latency only if pop_i fed the RAM read enable, a late path into the macro.
  localparam int unsigned StageDepth = 3;
  localparam int unsigned StagePtrWidth = 2;
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [AddrWidth-1:0] LastAddr = AddrWidth'(Depth - 1);

  logic [CountWidth-1:0] count_q;
  logic push;
  logic pop;

  logic [AddrWidth-1:0] ram_wptr_q;
  logic [AddrWidth-1:0] ram_rptr_q;
  logic [CountWidth-1:0] ram_count_q;
  logic ram_empty;
  logic ram_write;
  logic ram_read;
  logic ram_read_q;
  logic [Width-1:0] ram_rdata;

  logic [Width-1:0] stage_q[StageDepth];
  logic [StagePtrWidth-1:0] stage_head_q;
  logic [StagePtrWidth-1:0] stage_count_q;
  logic [StagePtrWidth:0] stage_reserved;
  logic stage_room;
  logic direct;
  logic [StagePtrWidth-1:0] arrive_slot;
  logic [StagePtrWidth-1:0] direct_slot;

  // Step a stage slot index around the three slots
  function automatic logic [StagePtrWidth-1:0] stage_slot(logic [StagePtrWidth-1:0] base,
                                                          logic [StagePtrWidth:0] offset);
    logic [StagePtrWidth:0] sum;
    sum = (StagePtrWidth + 1)'(base) + offset;
    if (sum >= (StagePtrWidth + 1)'(StageDepth)) begin
      sum = sum - (StagePtrWidth + 1)'(StageDepth);
    end
    return sum[StagePtrWidth-1:0];
  endfunction

  // Ports as in the flip-flop FIFO
  assign full_o = (count_q == CountWidth'(Depth));
  assign empty_o = (count_q == '0);
  assign count_o = count_q;
  assign push = push_i && (!full_o || pop_i);
  assign pop = pop_i && !empty_o;

  // Show the head entry
  always_comb begin
    case (stage_head_q)
      StagePtrWidth'(1): rdata_o = stage_q[1];
      StagePtrWidth'(2): rdata_o = stage_q[2];
      default: rdata_o = stage_q[0];
    endcase
  end

  // Route a push past the RAM while the RAM is empty and the stage has room, and
  // refill the stage from the RAM otherwise. Once the RAM holds entries, the stage
  // holds or awaits at least two, which covers the read latency and keeps the RAM
  // from filling, so a read never meets the word being written.
  assign stage_reserved = (StagePtrWidth + 1)'(stage_count_q) + (StagePtrWidth + 1)'(ram_read_q);
  assign stage_room = stage_reserved < (StagePtrWidth + 1)'(StageDepth);
  assign ram_empty = (ram_count_q == '0);
  assign direct = push && ram_empty && stage_room;
  assign ram_write = push && !direct;
  assign ram_read = !ram_empty && stage_room;

  // Total occupancy
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      count_q <= '0;
    end else if (push && !pop) begin
      count_q <= count_q + 1'b1;
    end else if (pop && !push) begin
      count_q <= count_q - 1'b1;
    end
  end

  // RAM pointers and occupancy
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      ram_wptr_q  <= '0;
      ram_rptr_q  <= '0;
      ram_count_q <= '0;
      ram_read_q  <= 1'b0;
    end else begin
      if (ram_write) begin
        ram_wptr_q <= (ram_wptr_q == LastAddr) ? '0 : ram_wptr_q + 1'b1;
      end
      if (ram_read) begin
        ram_rptr_q <= (ram_rptr_q == LastAddr) ? '0 : ram_rptr_q + 1'b1;
      end
      if (ram_write && !ram_read) begin
        ram_count_q <= ram_count_q + 1'b1;
      end else if (ram_read && !ram_write) begin
        ram_count_q <= ram_count_q - 1'b1;
      end
      ram_read_q <= ram_read;
    end
  end

  gna_ram_1r1w #(
      .Depth   (Depth),
      .Width   (Width),
      .HoldRead(1'b0)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (ram_write),
      .waddr_i(ram_wptr_q),
      .wdata_i(wdata_i),
      .re_i   (ram_read),
      .raddr_i(ram_rptr_q),
      .rdata_o(ram_rdata)
  );

  // Stage pointers and occupancy
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      stage_head_q  <= '0;
      stage_count_q <= '0;
    end else begin
      if (pop) begin
        stage_head_q <= stage_slot(stage_head_q, (StagePtrWidth + 1)'(1));
      end
      stage_count_q <= StagePtrWidth'(stage_reserved + (StagePtrWidth + 1)'(direct)
          - (StagePtrWidth + 1)'(pop));
    end
  end

  // Write the RAM word that arrives first, then a direct push behind it
  assign arrive_slot = stage_slot(stage_head_q, (StagePtrWidth + 1)'(stage_count_q));
  assign direct_slot = stage_slot(stage_head_q, stage_reserved);

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < StageDepth; i++) begin
      if (ram_read_q && (arrive_slot == StagePtrWidth'(i))) begin
        stage_q[i] <= ram_rdata;
      end else if (direct && (direct_slot == StagePtrWidth'(i))) begin
        stage_q[i] <= wdata_i;
      end
    end
  end

endmodule
