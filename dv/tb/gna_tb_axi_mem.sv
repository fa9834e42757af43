// AXI4 memory model

module gna_tb_axi_mem
  import gna_pkg::AddrWidth;
  import gna_pkg::AxiIdWidth;
  import gna_pkg::BeatWidth;
  import gna_pkg::BeatBytes;
  import gna_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic [AxiIdWidth-1:0] arid_i,
    input  logic [ AddrWidth-1:0] araddr_i,
    input  logic [           7:0] arlen_i,
    input  logic                  arvalid_i,
    output logic                  arready_o,

    output logic [AxiIdWidth-1:0] rid_o,
    output logic [ BeatWidth-1:0] rdata_o,
    output logic [           1:0] rresp_o,
    output logic                  rlast_o,
    output logic                  rvalid_o,
    input  logic                  rready_i,

    input  logic [AxiIdWidth-1:0] awid_i,
    input  logic [ AddrWidth-1:0] awaddr_i,
    input  logic [           7:0] awlen_i,
    input  logic                  awvalid_i,
    output logic                  awready_o,

    input  logic [BeatWidth-1:0] wdata_i,
    input  logic [BeatBytes-1:0] wstrb_i,
    input  logic                 wvalid_i,
    output logic                 wready_o,

    output logic [AxiIdWidth-1:0] bid_o,
    output logic [           1:0] bresp_o,
    output logic                  bvalid_o,
    input  logic                  bready_i
);

  typedef struct {
    logic [AxiIdWidth-1:0] id;
    longint unsigned       index;
    int unsigned           beats;
    int unsigned           next_beat;
    longint unsigned       due;
  } read_burst_t;

  typedef struct {
    logic [AxiIdWidth-1:0] id;
    longint unsigned       index;
    int unsigned           beats;
    int unsigned           done_beats;
    logic [1:0]            resp;
  } write_burst_t;

  typedef struct {
    tb_beat_t data;
    tb_strb_t strobes;
  } write_beat_t;

  typedef struct {
    logic [AxiIdWidth-1:0] id;
    logic [1:0]            resp;
    longint unsigned       due;
  } write_response_t;

  typedef struct {
    logic [AddrWidth-1:0] low;
    logic [AddrWidth-1:0] high;
    logic [1:0]           resp;
  } injection_t;

  localparam int unsigned KeepBurstPercent = 50;

  gna_tb_memory memory;
  gna_tb_random random;

  // Settings from the script
  int unsigned read_latency_min;
  int unsigned read_latency_max;
  int unsigned write_latency_min;
  int unsigned write_latency_max;
  bit reorder;
  int unsigned stall_ar;
  int unsigned stall_r;
  int unsigned stall_aw;
  int unsigned stall_w;
  int unsigned stall_b;
  injection_t read_injections[$];
  injection_t write_injections[$];

  // Traffic state
  longint unsigned cycle;
  read_burst_t reads[$];
  int presented;
  int last_burst;
  write_burst_t writes[$];
  write_beat_t write_data[$];
  write_response_t responses[$];

  initial begin
    memory = new();
    random = new(1);
    read_latency_min = 1;
    read_latency_max = 1;
    write_latency_min = 1;
    write_latency_max = 1;
    reorder = 1'b0;
    stall_ar = 0;
    stall_r = 0;
    stall_aw = 0;
    stall_w = 0;
    stall_b = 0;
    cycle = 0;
    presented = -1;
    last_burst = -1;
  end

  // Script controls
  task automatic set_seed(longint unsigned seed);
    random.reseed(seed);
  endtask

  task automatic set_read_latency(int unsigned low, int unsigned high);
    read_latency_min = low;
    read_latency_max = high;
  endtask

  task automatic set_write_latency(int unsigned low, int unsigned high);
    write_latency_min = low;
    write_latency_max = high;
  endtask

  task automatic set_reorder(bit enable);
    reorder = enable;
  endtask

  task automatic set_stalls(int unsigned ar, int unsigned r, int unsigned aw, int unsigned w,
                            int unsigned b);
    stall_ar = ar;
    stall_r  = r;
    stall_aw = aw;
    stall_w  = w;
    stall_b  = b;
  endtask

  task automatic add_read_injection(logic [AddrWidth-1:0] low, logic [AddrWidth-1:0] high,
                                    logic [1:0] resp);
    injection_t injection;
    injection.low  = low;
    injection.high = high;
    injection.resp = resp;
    read_injections.push_back(injection);
  endtask

  task automatic add_write_injection(logic [AddrWidth-1:0] low, logic [AddrWidth-1:0] high,
                                     logic [1:0] resp);
    injection_t injection;
    injection.low  = low;
    injection.high = high;
    injection.resp = resp;
    write_injections.push_back(injection);
  endtask

  task automatic clear_injections();
    read_injections.delete();
    write_injections.delete();
  endtask

  task automatic load(input string path, output int beats);
    beats = memory.load(path);
  endtask

  task automatic compare(input string path, output int mismatches);
    mismatches = memory.compare(path);
  endtask

  // Response for an address under a list of injections
  function automatic logic [1:0] injected(ref injection_t injections[$],
                                          input logic [AddrWidth-1:0] address);
    foreach (injections[i]) begin
      if (address >= injections[i].low && address <= injections[i].high) return injections[i].resp;
    end
    return 2'b00;
  endfunction

  // Latency of at least one cycle, counted to the handshake
  function automatic longint unsigned due_cycle(int unsigned low, int unsigned high);
    int unsigned latency;
    latency = random.between(low, high);
    if (latency == 0) latency = 1;
    return cycle + longint'(latency) - 1;
  endfunction

  // Pick the read burst whose beat goes out next, or -1
  function automatic int pick_read();
    int ready_count;
    int choice;
    if (reads.size() == 0) return -1;
    if (!reorder) return (reads[0].due <= cycle) ? 0 : -1;

    // Keep the current burst going half the time
    if (last_burst >= 0 && last_burst < reads.size()) begin
      if (reads[last_burst].due <= cycle && random.chance(KeepBurstPercent)) return last_burst;
    end

    ready_count = 0;
    foreach (reads[i]) begin
      if (reads[i].due <= cycle) ready_count++;
    end
    if (ready_count == 0) return -1;
    choice = int'(random.next() % ready_count);
    foreach (reads[i]) begin
      if (reads[i].due <= cycle) begin
        if (choice == 0) return i;
        choice--;
      end
    end
    return -1;
  endfunction

  // Commit buffered write beats to their bursts
  function automatic void drain_writes();
    while (writes.size() > 0 && write_data.size() > 0) begin
      write_beat_t beat;
      beat = write_data.pop_front();
      if (writes[0].resp == 2'b00 || writes[0].resp == 2'b01)
        memory.write_beat(writes[0].index + longint'(writes[0].done_beats), beat.data,
                          beat.strobes);
      writes[0].done_beats++;
      if (writes[0].done_beats == writes[0].beats) begin
        write_response_t response;
        response.id   = writes[0].id;
        response.resp = writes[0].resp;
        response.due  = due_cycle(write_latency_min, write_latency_max);
        responses.push_back(response);
        void'(writes.pop_front());
      end
    end
  endfunction

  // Queues and their indices change in place within the cycle, so the blocking updates are meant.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (!rst_ni) begin
      // Drop every outstanding transaction, keep the memory
      reads.delete();
      writes.delete();
      write_data.delete();
      responses.delete();
      presented  = -1;
      last_burst = -1;
      arready_o <= 1'b0;
      rvalid_o <= 1'b0;
      rid_o <= '0;
      rdata_o <= '0;
      rresp_o <= '0;
      rlast_o <= 1'b0;
      awready_o <= 1'b0;
      wready_o <= 1'b0;
      bvalid_o <= 1'b0;
      bid_o <= '0;
      bresp_o <= '0;
    end else begin
      // Accept a read address
      if (arvalid_i && arready_o) begin
        read_burst_t burst;
        burst.id = arid_i;
        burst.index = longint'(araddr_i) >> 6;
        burst.beats = int'(arlen_i) + 1;
        burst.next_beat = 0;
        burst.due = due_cycle(read_latency_min, read_latency_max);
        reads.push_back(burst);
      end
      arready_o <= !random.chance(stall_ar);

      // Retire the read beat taken this cycle
      if (rvalid_o && rready_i) begin
        reads[presented].next_beat++;
        last_burst = presented;
        if (reads[presented].next_beat == reads[presented].beats) begin
          reads.delete(presented);
          last_burst = -1;
        end
        presented = -1;
      end

      // Offer the next read beat
      if (presented < 0) begin
        int pick;
        pick = random.chance(stall_r) ? -1 : pick_read();
        if (pick >= 0) begin
          longint unsigned index;
          index = reads[pick].index + longint'(reads[pick].next_beat);
          presented = pick;
          rvalid_o <= 1'b1;
          rid_o <= reads[pick].id;
          rdata_o <= memory.read_beat(index);
          rresp_o <= injected(read_injections, AddrWidth'(index << 6));
          rlast_o <= reads[pick].next_beat + 1 == reads[pick].beats;
        end else begin
          rvalid_o <= 1'b0;
        end
      end

      // Accept a write address
      if (awvalid_i && awready_o) begin
        write_burst_t burst;
        burst.id = awid_i;
        burst.index = longint'(awaddr_i) >> 6;
        burst.beats = int'(awlen_i) + 1;
        burst.done_beats = 0;
        burst.resp = injected(write_injections, awaddr_i);
        writes.push_back(burst);
      end
      awready_o <= !random.chance(stall_aw);

      // Accept a write beat
      if (wvalid_i && wready_o) begin
        write_beat_t beat;
        if ($isunknown(wstrb_i)) tb_error("AXI write beat with unknown strobes");
        for (int i = 0; i < BeatBytes; i++) begin
          if (wstrb_i[i] && $isunknown(wdata_i[8*i+:8])) begin
            tb_error($sformatf("AXI write beat with unknown data in byte %0d", i));
            break;
          end
        end
        beat.data = wdata_i;
        beat.strobes = wstrb_i;
        write_data.push_back(beat);
      end
      wready_o <= !random.chance(stall_w);
      drain_writes();

      // Retire and offer write responses in order
      if (bvalid_o && bready_i) void'(responses.pop_front());
      if (!bvalid_o || bready_i) begin
        if (responses.size() > 0 && responses[0].due <= cycle && !random.chance(stall_b)) begin
          bvalid_o <= 1'b1;
          bid_o <= responses[0].id;
          bresp_o <= responses[0].resp;
        end else begin
          bvalid_o <= 1'b0;
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
