// AXI4 manager port checker

module gna_tb_axi_checker
  import gna_pkg::AddrWidth;
  import gna_pkg::AxiIdWidth;
  import gna_pkg::BeatWidth;
  import gna_pkg::BeatBytes;
  import gna_pkg::MaxReqBeats;
  import gna_pkg::NumReadIds;
  import gna_tb_pkg::*;
#(
    parameter int unsigned MaxBurstBeats = MaxReqBeats
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [AxiIdWidth-1:0] arid_i,
    input logic [ AddrWidth-1:0] araddr_i,
    input logic [           7:0] arlen_i,
    input logic [           2:0] arsize_i,
    input logic [           1:0] arburst_i,
    input logic [           3:0] arcache_i,
    input logic [           2:0] arprot_i,
    input logic                  arvalid_i,
    input logic                  arready_i,

    input logic [AxiIdWidth-1:0] rid_i,
    input logic [ BeatWidth-1:0] rdata_i,
    input logic [           1:0] rresp_i,
    input logic                  rlast_i,
    input logic                  rvalid_i,
    input logic                  rready_i,

    input logic [AxiIdWidth-1:0] awid_i,
    input logic [ AddrWidth-1:0] awaddr_i,
    input logic [           7:0] awlen_i,
    input logic [           2:0] awsize_i,
    input logic [           1:0] awburst_i,
    input logic [           3:0] awcache_i,
    input logic [           2:0] awprot_i,
    input logic                  awvalid_i,
    input logic                  awready_i,

    input logic [BeatWidth-1:0] wdata_i,
    input logic [BeatBytes-1:0] wstrb_i,
    input logic                 wlast_i,
    input logic                 wvalid_i,
    input logic                 wready_i,

    input logic [AxiIdWidth-1:0] bid_i,
    input logic [           1:0] bresp_i,
    input logic                  bvalid_i,
    input logic                  bready_i
);

  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [2:0] BeatSize = 3'd6;
  localparam int unsigned PageBytes = 4096;

  // ID, address, len, size, burst, cache and prot
  localparam int unsigned AddressPayloadWidth = AxiIdWidth + AddrWidth + 8 + 3 + 2 + 4 + 3;

  // Pin samples of the last three edges
  logic [2:0] reset_history;

  // Begin neither in reset nor operating, which holds until three pin samples are in
  initial reset_history = 3'b011;

  always @(posedge clk_i) reset_history <= {reset_history[1:0], rst_ni};

  // The block enters reset with the pin and leaves it two edges late; the memory
  // model follows the pin at once.
  logic in_reset;
  logic operating;
  logic model_operating;

  assign in_reset = reset_history[2:1] === 2'b00;
  assign operating = reset_history === 3'b111 && rst_ni === 1'b1;
  assign model_operating = operating;

  // Burst shape rule shared by both address channels
  function automatic bit legal_burst(logic [11:0] offset, logic [7:0] length, logic [2:0] size,
                                     logic [1:0] burst, logic [3:0] cache, logic [2:0] prot);
    int unsigned page_end;
    page_end = int'(offset) + (int'(length) + 1) * BeatBytes;
    return burst == BurstIncr && size == BeatSize && int'(length) < MaxBurstBeats &&
           offset[5:0] == '0 && page_end <= PageBytes && cache == '0 && prot == '0;
  endfunction

  function automatic string burst_text(logic [AddressPayloadWidth-1:0] payload);
    logic [AxiIdWidth-1:0] id;
    logic [AddrWidth-1:0] address;
    logic [7:0] length;
    logic [2:0] size;
    logic [1:0] burst;
    logic [6:0] cache_prot;
    {id, address, length, size, burst, cache_prot} = payload;
    return $sformatf(
        "id %0d addr 0x%010h len %0d size %0d burst %0d cache/prot 0x%02h",
        id,
        address,
        length,
        size,
        burst,
        cache_prot
    );
  endfunction

  default clocking @(posedge clk_i);
  endclocking

  // Payloads held from valid to ready
  logic [AddressPayloadWidth-1:0] ar_payload;
  logic [AddressPayloadWidth-1:0] aw_payload;
  logic [BeatWidth+BeatBytes:0] w_payload;
  logic [AxiIdWidth+BeatWidth+2:0] r_payload;
  logic [AxiIdWidth+1:0] b_payload;

  assign ar_payload = {arid_i, araddr_i, arlen_i, arsize_i, arburst_i, arcache_i, arprot_i};
  assign aw_payload = {awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awcache_i, awprot_i};
  assign w_payload  = {wdata_i, wstrb_i, wlast_i};
  assign r_payload  = {rid_i, rdata_i, rresp_i, rlast_i};
  assign b_payload  = {bid_i, bresp_i};

  // Burst shape rule checked on each address channel
  logic ar_shape;
  logic aw_shape;
  logic ar_legal;
  logic aw_legal;

  assign ar_shape = legal_burst(araddr_i[11:0], arlen_i, arsize_i, arburst_i, arcache_i, arprot_i);
  assign aw_shape = legal_burst(awaddr_i[11:0], awlen_i, awsize_i, awburst_i, awcache_i, awprot_i);
  assign ar_legal = !$isunknown(ar_payload) && ar_shape;
  assign aw_legal = !$isunknown(aw_payload) && aw_shape && awid_i == '0;

  // Quiet outputs in reset
  assert property (in_reset |-> !arvalid_i && !awvalid_i && !wvalid_i)
  else tb_error("AXI valid high while the block is in reset");

  assert property (in_reset |-> !rready_i && !bready_i)
  else tb_error("AXI rready or bready high while the block is in reset");

  // Known controls out of reset
  assert property (disable iff (rst_ni !== 1'b1) operating |-> !$isunknown({arvalid_i, awvalid_i, wvalid_i, rready_i, bready_i}))
  else tb_error("AXI control output unknown");

  assert property (disable iff (rst_ni !== 1'b1) operating |-> rready_i && bready_i)
  else tb_error("AXI rready or bready low while the block is out of reset");

  // Read address channel
  assert property (disable iff (rst_ni !== 1'b1) operating && arvalid_i && !arready_i |=> arvalid_i && $stable(ar_payload))
  else tb_error("AXI AR dropped or changed before arready");

  assert property (disable iff (rst_ni !== 1'b1) operating && arvalid_i |-> ar_legal)
  else tb_error({"AXI illegal read burst ", burst_text(ar_payload)});

  // Write address channel
  assert property (disable iff (rst_ni !== 1'b1) operating && awvalid_i && !awready_i |=> awvalid_i && $stable(aw_payload))
  else tb_error("AXI AW dropped or changed before awready");

  assert property (disable iff (rst_ni !== 1'b1) operating && awvalid_i |-> aw_legal)
  else tb_error({"AXI illegal write burst ", burst_text(aw_payload)});

  // Write data channel
  assert property (disable iff (rst_ni !== 1'b1) operating && wvalid_i && !wready_i |=> wvalid_i && $stable(w_payload))
  else tb_error("AXI W dropped or changed before wready");

  assert property (disable iff (rst_ni !== 1'b1) operating && wvalid_i |-> !$isunknown({wstrb_i, wlast_i}))
  else tb_error("AXI wstrb or wlast unknown");

  // Responses from the memory model
  assert property (disable iff (rst_ni !== 1'b1) model_operating && rvalid_i && !rready_i |=> rvalid_i && $stable(r_payload))
  else tb_error("AXI R dropped or changed before rready");

  assert property (disable iff (rst_ni !== 1'b1) model_operating && bvalid_i && !bready_i |=> bvalid_i && $stable(b_payload))
  else tb_error("AXI B dropped or changed before bready");

  // Read IDs and write bursts in flight
  logic [NumReadIds-1:0] read_busy;
  int unsigned write_lengths[$];
  int unsigned write_beat;
  logic address_waiting;

  // The burst queue and beat count change in place, so the blocking updates are meant.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i) begin
    if (!operating) begin
      read_busy <= '0;
      write_lengths.delete();
      write_beat = 0;
      address_waiting <= 1'b0;
    end else begin
      logic [NumReadIds-1:0] busy;
      busy = read_busy;

      // Retire a read ID on its last beat
      if (rvalid_i && rready_i) begin
        if (!busy[rid_i]) tb_error($sformatf("AXI read beat for idle ID %0d", rid_i));
        if (rlast_i) busy[rid_i] = 1'b0;
      end

      // Claim a read ID
      if (arvalid_i && arready_i) begin
        if (busy[arid_i]) tb_error($sformatf("AXI read ID %0d reused while outstanding", arid_i));
        busy[arid_i] = 1'b1;
      end
      read_busy <= busy;

      // Note each write address when it first appears
      if (awvalid_i && !address_waiting) write_lengths.push_back(int'(awlen_i) + 1);
      address_waiting <= awvalid_i && !awready_i;

      // Match write beats to their addresses
      if (wvalid_i && write_lengths.size() == 0)
        tb_error("AXI wvalid before the awvalid of its burst");
      if (wvalid_i && wready_i && write_lengths.size() > 0) begin
        write_beat++;
        if (wlast_i != (write_beat == write_lengths[0]))
          tb_error(
              $sformatf(
              "AXI wlast %0d on beat %0d of a %0d-beat burst", wlast_i, write_beat, write_lengths[0]
              ));
        if (write_beat == write_lengths[0]) begin
          void'(write_lengths.pop_front());
          write_beat = 0;
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // Burst shapes and responses seen
  // Each covergroup becomes a class in Verilator, and its generated members trip these two rules.
  /* verilator lint_off VARHIDDEN */
  /* verilator lint_off UNUSEDSIGNAL */
  covergroup burst_cg with function sample (
      bit is_write, int unsigned burst_beats, int unsigned reads_in_flight
  );
    channel: coverpoint is_write;
    length: coverpoint burst_beats {
      bins single = {1};
      bins short_burst = {[2 : 4]};
      bins long_burst = {[5 : 15]};
      bins full = {16};
    }
    depth: coverpoint reads_in_flight {
      bins idle = {0}; bins few = {[1 : 15]}; bins many = {[16 : 62]}; bins nearly_all = {63};
    }
    channel_length: cross channel, length;
  endgroup

  covergroup response_cg with function sample (bit is_write, logic [1:0] response_code);
    channel: coverpoint is_write;
    response: coverpoint response_code;
    channel_response: cross channel, response;
  endgroup
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on VARHIDDEN */

  burst_cg bursts = new();
  response_cg responses = new();

  always @(posedge clk_i) begin
    if (operating) begin
      if (arvalid_i && arready_i) bursts.sample(1'b0, int'(arlen_i) + 1, $countones(read_busy));
      if (awvalid_i && awready_i) bursts.sample(1'b1, int'(awlen_i) + 1, 0);
      if (rvalid_i && rready_i && rlast_i) responses.sample(1'b0, rresp_i);
      if (bvalid_i && bready_i) responses.sample(1'b1, bresp_i);
    end
  end

  // Traffic worth seeing
  logic read_switch;

  assign read_switch = rvalid_i && rready_i && rid_i != $past(rid_i);

  cover property (operating && rvalid_i && rready_i && !rlast_i ##1 read_switch);
  cover property (operating && arvalid_i && arready_i && int'(arlen_i) == MaxBurstBeats - 1);
  cover property (operating && rvalid_i && rready_i && rresp_i[1]);
  cover property (operating && bvalid_i && bready_i && bresp_i[1]);

endmodule
