// Address arbiter with beat shares

module gna_mem_arb
  import gna_pkg::*;
#(
    parameter  int unsigned NumReaders    = 4,
    localparam int unsigned NumRequesters = NumReaders + MemWriters,
    localparam int unsigned NumShared     = NumReaders,
    localparam int unsigned SharedWidth   = $clog2(NumShared),
    localparam int unsigned SlotCount     = 1 << SharedWidth,
    localparam int unsigned ReaderWidth   = $clog2(NumReaders),
    localparam int unsigned SpentWidth    = 9
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic [   NumReaders-1:0][MemShareWidth-1:0] rd_share_i,
    input  logic [   MemWriters-1:0][MemShareWidth-1:0] wr_share_i,
    input  logic [NumRequesters-1:0]                    want_i,
    input  logic [   NumReaders-1:0]                    read_ok_i,
    output logic [  ReaderWidth-1:0]                    read_pick_o,
    input  logic [NumRequesters-1:0]                    req_i,
    input  logic                                        ar_open_i,
    input  logic                                        aw_open_i,
    input  logic                                        stop_i,
    input  logic [ReqBeatsWidth-1:0]                    beats_m1_i [NumRequesters],
    output logic [NumRequesters-1:0]                    grant_o
);

  // Requester numbering: the readers, then the status and output writers. The
  // shared slots are readers 1 and up followed by the output writer.
  localparam int unsigned ReqDesc = 0;
  localparam int unsigned ReqStatus = NumReaders;
  localparam int unsigned ReqBack = NumReaders + 1;

  function automatic int unsigned shared_requester(int unsigned slot);
    return (slot < NumShared - 1) ? slot + 1 : ReqBack;
  endfunction

  // Step a slot number around the shared slots
  function automatic logic [SharedWidth-1:0] slot_after(logic [SharedWidth-1:0] slot,
                                                        logic [SharedWidth-1:0] steps);
    logic [SharedWidth:0] sum;
    sum = {1'b0, slot} + {1'b0, steps};
    if (sum >= (SharedWidth + 1)'(NumShared)) begin
      sum = sum - (SharedWidth + 1)'(NumShared);
    end
    return sum[SharedWidth-1:0];
  endfunction

  typedef struct packed {
    logic [NumRequesters-1:0] grant;
    logic                     charged;
    logic [SharedWidth-1:0]   turn;
    logic [SpentWidth-1:0]    spent;
  } decision_t;

  logic [7:0] share_cfg[NumShared];
  logic [7:0] share_q[NumShared];
  logic [7:0] slot_share[SlotCount];
  logic [SharedWidth-1:0] turn_q;
  logic [SpentWidth-1:0] spent_q;
  logic [SlotCount-1:0] shared_want;
  logic [SlotCount-1:0] shared_read_ok;
  logic [SharedWidth-1:0] read_slot;
  logic [ReqBeatsWidth-1:0] shared_beats_m1[SlotCount];
  logic [NumRequesters-1:0] read_mask;
  logic [NumRequesters-1:0] write_mask;
  decision_t decisions[4];
  decision_t decision;
  logic [NumRequesters-1:0] allowed;
  logic [2*MemShareWidth-1:0] unused_shares;

  // Register the shares, a share of 0 counting as 1. The descriptor and status
  // requesters take precedence and have none.
  assign unused_shares = {rd_share_i[ReqDesc], wr_share_i[0]};

  for (genvar s = 0; s < NumShared - 1; s++) begin : g_read_share
    assign share_cfg[s] = rd_share_i[s+1];
  end

  assign share_cfg[NumShared-1] = wr_share_i[1];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumShared; s++) begin
        share_q[s] <= 8'd1;
      end
    end else begin
      for (int s = 0; s < NumShared; s++) begin
        share_q[s] <= (share_cfg[s] == '0) ? 8'd1 : share_cfg[s];
      end
    end
  end

  // Pad the slots to a power of two, so that no slot number reads past an end
  always_comb begin
    for (int s = 0; s < SlotCount; s++) begin
      shared_want[s] = 1'b0;
      shared_beats_m1[s] = '0;
      slot_share[s] = 8'd1;
      if (s < NumShared) begin
        shared_want[s] = want_i[shared_requester(s)];
        shared_beats_m1[s] = beats_m1_i[shared_requester(s)];
        slot_share[s] = share_q[s];
      end
    end
  end

  // Name the reader a read grant goes to, ignoring whether the AR channel is
  // open. It matches the grant whenever a reader is granted, and it keeps
  // ARREADY out of the payload select.
  assign shared_read_ok = SlotCount'({1'b0, read_ok_i[NumReaders-1:1]});

  always_comb begin
    read_slot = turn_q;
    for (int k = NumShared - 1; k >= 0; k--) begin
      if (shared_read_ok[slot_after(turn_q, SharedWidth'(k))]) begin
        read_slot = slot_after(turn_q, SharedWidth'(k));
      end
    end
    read_pick_o = read_ok_i[ReqDesc] ? ReaderWidth'(ReqDesc) : ReaderWidth'(read_slot) + 1'b1;
  end

  // Give descriptor and status requests precedence, then pick the first shared
  // requester from the current turn onward. Charge the granted beats and pass
  // the turn once the share is spent. A grant made while the holder of the turn
  // waits for an ID or a free channel is not charged, so a client that is only
  // blocked keeps its turn.
  function automatic decision_t arbitrate(logic [NumRequesters-1:0] req);
    decision_t result;
    logic [SlotCount-1:0] shared_req;
    logic [SharedWidth-1:0] pick;
    logic picked;
    logic [SpentWidth-1:0] spent;

    shared_req = '0;
    for (int s = 0; s < NumShared; s++) begin
      shared_req[s] = req[shared_requester(s)];
    end
    pick   = turn_q;
    picked = 1'b0;
    for (int k = 0; k < NumShared; k++) begin
      if (!picked && shared_req[slot_after(turn_q, SharedWidth'(k))]) begin
        pick   = slot_after(turn_q, SharedWidth'(k));
        picked = 1'b1;
      end
    end

    result.grant   = '0;
    result.charged = 1'b0;
    if (req[ReqDesc]) begin
      result.grant[ReqDesc] = 1'b1;
    end else if (req[ReqStatus]) begin
      result.grant[ReqStatus] = 1'b1;
    end else if (picked) begin
      for (int s = 0; s < NumShared; s++) begin
        result.grant[shared_requester(s)] = (pick == SharedWidth'(s));
      end
      result.charged = (pick == turn_q) || !shared_want[turn_q];
    end

    spent = ((pick == turn_q) ? spent_q : '0) + SpentWidth'(shared_beats_m1[pick]) + 1'b1;
    if (spent >= SpentWidth'(slot_share[pick])) begin
      result.turn  = slot_after(pick, SharedWidth'(1));
      result.spent = '0;
    end else begin
      result.turn  = pick;
      result.spent = spent;
    end
    return result;
  endfunction

  // Decide for each state of the AR and AW channels, and let their late
  // readies only choose. During stop only the status writer may be granted.
  for (genvar r = 0; r < NumRequesters; r++) begin : g_mask
    assign read_mask[r]  = (r < NumReaders);
    assign write_mask[r] = (r == ReqStatus) || (r == ReqBack);
  end

  always_comb begin
    for (int c = 0; c < 4; c++) begin
      logic [NumRequesters-1:0] closed;
      closed = (c[1] ? '0 : read_mask) | (c[0] ? '0 : write_mask);
      decisions[c] = arbitrate(req_i & ~closed);
    end
  end

  assign decision = decisions[{ar_open_i, aw_open_i}];
  assign allowed  = stop_i ? NumRequesters'(1 << ReqStatus) : '1;
  assign grant_o  = decision.grant & allowed;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      turn_q  <= '0;
      spent_q <= '0;
    end else if (decision.charged && !stop_i) begin
      turn_q  <= decision.turn;
      spent_q <= decision.spent;
    end
  end

endmodule
