// Write data and response channels

module gna_mem_wr_chan
  import gna_pkg::*;
#(
    parameter int unsigned DataQueueDepth = 4,
    parameter int unsigned RespQueueDepth = 32,
    localparam int unsigned LineWidth = AddrWidth - $clog2(BeatBytes),
    localparam int unsigned NumClients = 2,
    localparam int unsigned DataCountWidth = $clog2(DataQueueDepth + 1),
    localparam int unsigned RespCountWidth = $clog2(RespQueueDepth + 1)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           aw_grant_i,
    input  wr_client_e                     aw_client_i,
    input  logic       [ReqBeatsWidth-1:0] aw_beats_m1_i,
    input  logic       [    LineWidth-1:0] aw_line_i,
    input  logic                           aw_first_i,
    input  logic                           aw_last_i,
    output logic                           aw_space_o,
    output logic       [   NumClients-1:0] read_o,
    input  beat_t                          read_data_i  [NumClients],
    input  strb_t                          read_strb_i  [NumClients],
    input  logic       [  WrMarkWidth-1:0] read_mark_i  [NumClients],
    output beat_t                          wdata_o,
    output strb_t                          wstrb_o,
    output logic                           wlast_o,
    output logic                           wvalid_o,
    input  logic                           wready_i,
    input  logic       [              1:0] bresp_i,
    input  logic                           bvalid_i,
    output logic                           bready_o,
    output logic       [   NumClients-1:0] rsp_valid_o,
    output logic                           rsp_err_o,
    output logic                           err_valid_o,
    output err_code_e                      err_code_o,
    output client_e                        err_client_o,
    output addr_t                          err_addr_o,
    output logic       [   NumClients-1:0] sent_valid_o,
    output logic       [  WrMarkWidth-1:0] sent_mark_o,
    output logic                           perf_beat_o,
    output logic                           idle_o
);

  typedef struct packed {
    wr_client_e               client;
    logic [ReqBeatsWidth-1:0] beats_m1;
  } data_entry_t;

  typedef struct packed {
    wr_client_e           client;
    logic                 first;
    logic                 last;
    logic [LineWidth-1:0] line;
  } resp_entry_t;

  data_entry_t data_push;
  data_entry_t data_head;
  resp_entry_t resp_push;
  resp_entry_t resp_head;
  logic unused_data_full;
  logic issue_valid_q;
  logic data_empty;
  logic data_pop;
  logic unused_resp_full;
  logic resp_empty;
  logic [DataCountWidth-1:0] data_count;
  logic [RespCountWidth-1:0] resp_count;

  logic [ReqBeatsWidth-1:0] beat_q;
  logic pending_q;
  wr_client_e pending_client_q;
  logic pending_last_q;
  logic consume;
  logic fetch;
  logic w_valid_q;
  wr_client_e w_client_q;
  logic [WrMarkWidth-1:0] w_mark_q;

  logic b_valid_q;
  logic [1:0] b_resp_q;
  logic b_error;
  logic request_error;
  logic [NumClients-1:0] err_acc_q;

  // Queue each issued burst for its data and its response
  // Queue each issued burst a cycle after its grant, to keep AWREADY away
  // from the wide queue enables
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
    end else begin
      issue_valid_q <= aw_grant_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_grant_i) begin
      data_push.client <= aw_client_i;
      data_push.beats_m1 <= aw_beats_m1_i;
      resp_push.client <= aw_client_i;
      resp_push.first <= aw_first_i;
      resp_push.last <= aw_last_i;
      resp_push.line <= aw_line_i;
    end
  end

  assign aw_space_o = (data_count + DataCountWidth'(issue_valid_q) < DataCountWidth'(DataQueueDepth))
      && (resp_count + RespCountWidth'(issue_valid_q) < RespCountWidth'(RespQueueDepth));

  gna_fifo #(
      .Width($bits(data_entry_t)),
      .Depth(DataQueueDepth)
  ) u_data_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (issue_valid_q),
      .wdata_i(data_push),
      .full_o (unused_data_full),
      .pop_i  (data_pop),
      .rdata_o(data_head),
      .empty_o(data_empty),
      .count_o(data_count)
  );

  gna_fifo #(
      .Width($bits(resp_entry_t)),
      .Depth(RespQueueDepth)
  ) u_resp_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (issue_valid_q),
      .wdata_i(resp_push),
      .full_o (unused_resp_full),
      .pop_i  (b_valid_q),
      .rdata_o(resp_head),
      .empty_o(resp_empty),
      .count_o(resp_count)
  );

  // Fetch buffered beats; the buffer RAM output holds one beat until consumed
  assign consume = pending_q && (!w_valid_q || wready_i);
  assign fetch = !data_empty && (!pending_q || consume);
  assign data_pop = fetch && (beat_q == data_head.beats_m1);

  always_comb begin
    read_o = '0;
    read_o[data_head.client] = fetch;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      beat_q <= '0;
      pending_q <= 1'b0;
      pending_client_q <= WR_STATUS;
      pending_last_q <= 1'b0;
    end else if (fetch) begin
      beat_q <= data_pop ? '0 : beat_q + 1'b1;
      pending_q <= 1'b1;
      pending_client_q <= data_head.client;
      pending_last_q <= data_pop;
    end else if (consume) begin
      pending_q <= 1'b0;
    end
  end

  // Drive W from a register
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
    end else if (consume) begin
      w_valid_q <= 1'b1;
    end else if (wready_i) begin
      w_valid_q <= 1'b0;
    end
  end

  assign wvalid_o = w_valid_q && rst_ni;

  always_ff @(posedge clk_i) begin
    if (consume) begin
      wdata_o  <= read_data_i[pending_client_q];
      wstrb_o  <= read_strb_i[pending_client_q];
      wlast_o  <= pending_last_q;
      w_mark_q <= read_mark_i[pending_client_q];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      w_client_q <= WR_STATUS;
    end else if (consume) begin
      w_client_q <= pending_client_q;
    end
  end

  // Report each beat to its client a cycle after its transfer
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sent_valid_o <= '0;
    end else begin
      sent_valid_o <= '0;
      sent_valid_o[w_client_q] <= w_valid_q && wready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_valid_q && wready_i) begin
      sent_mark_o <= w_mark_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      perf_beat_o <= 1'b0;
    end else begin
      perf_beat_o <= w_valid_q && wready_i;
    end
  end

  // Capture B responses
  assign bready_o = rst_ni;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= bvalid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bvalid_i) begin
      b_resp_q <= bresp_i;
    end
  end

  assign b_error = b_resp_q[1];

  // Answer each request once its last piece has its response. The first piece
  // overwrites the saved error, so a second piece dropped at stop leaves nothing behind.
  assign request_error = (!resp_head.first && err_acc_q[resp_head.client]) || b_error;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_valid_o <= '0;
      err_acc_q   <= '0;
      err_valid_o <= 1'b0;
    end else begin
      rsp_valid_o <= '0;
      err_valid_o <= b_valid_q && b_error;
      if (b_valid_q) begin
        rsp_valid_o[resp_head.client] <= resp_head.last;
        err_acc_q[resp_head.client]   <= request_error;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_valid_q) begin
      rsp_err_o <= request_error;
      err_code_o <= b_resp_q[0] ? ERR_WR_DECERR : ERR_WR_SLVERR;
      err_client_o <= (resp_head.client == WR_STATUS) ? CLIENT_STATUS : CLIENT_WRITE;
      err_addr_o <= {resp_head.line, {$clog2(BeatBytes) {1'b0}}};
    end
  end

  assign idle_o = !issue_valid_q && data_empty && resp_empty && !pending_q && !w_valid_q && !b_valid_q
      && (rsp_valid_o == '0) && (sent_valid_o == '0);

endmodule
