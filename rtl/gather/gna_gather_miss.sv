// Miss queue and burst issue

module gna_gather_miss
  import gna_pkg::*;
  import gna_gather_pkg::*;
#(
    parameter int unsigned Depth = 16,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Requests with missing blocks
    input  logic                   push_i,
    input  miss_t                  push_miss_i,
    output logic  [CountWidth-1:0] count_o,
    output logic                   idle_o,

    // Read requests
    output logic                          req_valid_o,
    input  logic                          req_ready_i,
    output addr_t                         req_addr_o,
    output logic      [ReqBeatsWidth-1:0] req_beats_m1_o,
    output read_tag_t                     req_tag_o
);

  logic empty;
  logic take;
  logic done;
  miss_t queue_head;
  miss_tag_t head_tag_q;
  row_addr_t head_row_q;
  logic head_valid_q;
  logic [3:0] remaining_q;
  logic [BlockWidth-1:0] first;
  logic [3:0] run;
  logic [BlockWidth:0] run_length;
  logic load;
  logic req_valid_q;
  addr_t req_addr_q;
  logic [ReqBeatsWidth-1:0] req_beats_m1_q;
  miss_tag_t req_tag_q;
  miss_tag_t tag;

  // Queue the requests in order; credits at the request port keep the queue from filling
  gna_fifo #(
      .Width($bits(miss_t)),
      .Depth(Depth)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (push_i),
      .wdata_i(push_miss_i),
      /* verilator lint_off PINCONNECTEMPTY */
      .full_o (),
      /* verilator lint_on PINCONNECTEMPTY */
      .pop_i  (take),
      .rdata_o(queue_head),
      .empty_o(empty),
      .count_o(count_o)
  );

  // Hold the oldest request in a register while its runs issue
  assign load = head_valid_q && (!req_valid_q || req_ready_i);
  assign done = load && (remaining_q & ~run) == '0;
  assign take = !empty && (!head_valid_q || done);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      head_valid_q <= 1'b0;
      remaining_q  <= '0;
    end else if (take) begin
      head_valid_q <= 1'b1;
      remaining_q  <= queue_head.blocks;
    end else if (done) begin
      head_valid_q <= 1'b0;
      remaining_q  <= '0;
    end else if (load) begin
      remaining_q <= remaining_q & ~run;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      head_tag_q <= '{
          spare: '0,
          ctx: queue_head.ctx,
          first_block: '0,
          slot: queue_head.slot,
          core: queue_head.core,
          coef: queue_head.coef
      };
      head_row_q <= queue_head.row;
    end
  end

  // Find the first run of contiguous missing blocks
  always_comb begin
    logic going;
    first = '0;
    for (int b = 3; b >= 0; b--) begin
      if (remaining_q[b]) begin
        first = BlockWidth'(b);
      end
    end
    run = '0;
    going = 1'b1;
    run_length = '0;
    for (int b = 0; b < 4; b++) begin
      if (BlockWidth'(b) >= first) begin
        if (remaining_q[b] && going) begin
          run[b] = 1'b1;
          run_length = run_length + 1'b1;
        end else begin
          going = 1'b0;
        end
      end
    end
  end

  // Build the read tag
  always_comb begin
    tag = head_tag_q;
    tag.first_block = first;
  end

  // Register the request without reserving room for its beats. Every beat goes straight to its
  // core and to a fill buffer that drops it when full, and at most one beat arrives per cycle.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      req_valid_q <= 1'b0;
    end else if (load) begin
      req_valid_q <= 1'b1;
    end else if (req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      req_addr_q <= {head_row_q + RowAddrWidth'(first), {$clog2(BlockBytes) {1'b0}}};
      req_beats_m1_q <= ReqBeatsWidth'(run_length - 1'b1);
      req_tag_q <= tag;
    end
  end

  assign req_valid_o = req_valid_q;
  assign req_addr_o = req_addr_q;
  assign req_beats_m1_o = req_beats_m1_q;
  assign req_tag_o = req_tag_q;
  assign idle_o = empty && !head_valid_q && !req_valid_q;

endmodule
