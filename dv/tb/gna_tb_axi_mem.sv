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
    bit                    held;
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
  injection_t slow_reads[$];
  int unsigned slow_latencies[$];
  int unsigned pair_limit;

  // Traffic state
  longint unsigned cycle;
  read_burst_t reads[$];
  int presented;
  int last_burst;
  write_burst_t writes[$];
  write_beat_t write_data[$];
  write_response_t responses[$];
  bit pair_armed;
  bit pair_release;
  bit pair_taken;
  longint unsigned hold_start;
  int unsigned pairs;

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
    pair_limit = 0;
    pair_armed = 1'b0;
    pair_release = 1'b0;
    pair_taken = 1'b0;
    hold_start = 0;
    pairs = 0;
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

  // The next read burst that touches a range takes a fixed latency
  task automatic add_slow_read(logic [AddrWidth-1:0] low, logic [AddrWidth-1:0] high,
                               int unsigned latency);
    injection_t range;
    range.low  = low;
    range.high = high;
    range.resp = 2'b00;
    slow_reads.push_back(range);
    slow_latencies.push_back(latency);
  endtask

  // Hold the next error read beat and the next error write response, up to limit cycles, and
  // release them in the same cycle
  task automatic pair_errors(int unsigned limit);
    pair_limit = limit;
    pair_armed = limit != 0;
    hold_start = 0;
  endtask

  function automatic int unsigned slow_reads_left();
    return slow_reads.size();
  endfunction

  function automatic int unsigned paired_count();
    return pairs;
  endfunction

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

  // Pick the read burst whose beat goes out next, or -1, passing over a held burst
  function automatic int pick_read();
    int ready_count;
    int choice;
    if (reads.size() == 0) return -1;
    if (!reorder) begin
      foreach (reads[i]) begin
        if (!reads[i].held) return (reads[i].due <= cycle) ? i : -1;
      end
      return -1;
    end

    // Keep the current burst going half the time
    if (last_burst >= 0 && last_burst < reads.size()) begin
      if (reads[last_burst].due <= cycle && !reads[last_burst].held) begin
        if (random.chance(KeepBurstPercent)) return last_burst;
      end
    end

    ready_count = 0;
    foreach (reads[i]) begin
      if (reads[i].due <= cycle && !reads[i].held) ready_count++;
    end
    if (ready_count == 0) return -1;
    choice = int'(random.next() % ready_count);
    foreach (reads[i]) begin
      if (reads[i].due <= cycle && !reads[i].held) begin
        if (choice == 0) return i;
        choice--;
      end
    end
    return -1;
  endfunction

  // Address of the next beat of a read burst
  function automatic logic [AddrWidth-1:0] next_read_address(int burst);
    return AddrWidth'((reads[burst].index + longint'(reads[burst].next_beat)) << 6);
  endfunction

  // Held read burst, or -1
  function automatic int held_read();
    foreach (reads[i]) begin
      if (reads[i].held) return i;
    end
    return -1;
  endfunction

  // Error response at the head of the write responses, kept back while a pair is armed
  function automatic bit write_error_first();
    return responses.size() > 0 && responses[0].resp[1];
  endfunction

  function automatic bit write_error_due();
    return write_error_first() && responses[0].due <= cycle;
  endfunction

  // Head write response that may go out now
  function automatic bit response_ready();
    if (responses.size() == 0 || responses[0].due > cycle) return 1'b0;
    return !(pair_armed && write_error_first());
  endfunction

  // Present the next beat of a read burst
  task automatic present_read(int burst);
    presented = burst;
    rvalid_o <= 1'b1;
    rid_o <= reads[burst].id;
    rdata_o <= memory.read_beat(reads[burst].index + longint'(reads[burst].next_beat));
    rresp_o <= injected(read_injections, next_read_address(burst));
    rlast_o <= reads[burst].next_beat + 1 == reads[burst].beats;
  endtask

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
      presented = -1;
      last_burst = -1;
      pair_release = 1'b0;
      pair_taken = 1'b0;
      hold_start = 0;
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
        int slow;
        logic [AddrWidth-1:0] last_byte;
        burst.id = arid_i;
        burst.index = longint'(araddr_i) >> 6;
        burst.beats = int'(arlen_i) + 1;
        burst.next_beat = 0;
        burst.due = due_cycle(read_latency_min, read_latency_max);
        slow = -1;
        last_byte = araddr_i + (AddrWidth'(arlen_i) << 6) + AddrWidth'(BeatBytes - 1);
        foreach (slow_reads[i]) begin
          if (slow < 0 && araddr_i <= slow_reads[i].high && last_byte >= slow_reads[i].low)
            slow = i;
        end
        if (slow >= 0) begin
          burst.due = due_cycle(slow_latencies[slow], slow_latencies[slow]);
          $display("TB read 0x%010h held for %0d cycles", araddr_i, slow_latencies[slow]);
          slow_reads.delete(slow);
          slow_latencies.delete(slow);
        end
        burst.held = 1'b0;
        reads.push_back(burst);
      end
      arready_o <= !random.chance(stall_ar);

      // Check that the block took both responses of a released pair in one cycle
      if (pair_taken && !(rvalid_o && rready_i && bvalid_o && bready_i))
        tb_error("AXI paired error responses were not taken in one cycle");
      pair_taken = 1'b0;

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

      // Retire the write response taken this cycle
      if (bvalid_o && bready_i) void'(responses.pop_front());

      // Release a held error beat and error response together once both are waiting
      pair_release = pair_armed && presented < 0 && (!bvalid_o || bready_i) &&
          held_read() >= 0 && write_error_due();
      if (pair_release) begin
        int burst;
        burst = held_read();
        reads[burst].held = 1'b0;
        present_read(burst);
        pair_armed = 1'b0;
        pair_taken = 1'b1;
        pairs++;
        $display("TB read error at 0x%010h and write error released at cycle %0d, held from %0d",
                 next_read_address(burst), cycle, hold_start);
        hold_start = 0;
      end

      // Give up on a pair whose partner does not come
      if (pair_armed && (held_read() >= 0 || write_error_due())) begin
        if (hold_start == 0) hold_start = cycle;
        if (cycle - hold_start >= longint'(pair_limit)) begin
          tb_error($sformatf("AXI error response held %0d cycles without a partner", pair_limit));
          if (held_read() >= 0) reads[held_read()].held = 1'b0;
          pair_armed = 1'b0;
        end
      end

      // Offer the next read beat, holding the first error beat of a pair
      if (presented < 0) begin
        int pick;
        pick = random.chance(stall_r) ? -1 : pick_read();
        if (pick >= 0 && pair_armed && held_read() < 0) begin
          logic [1:0] resp;
          resp = injected(read_injections, next_read_address(pick));
          if (resp[1]) begin
            reads[pick].held = 1'b1;
            pick = -1;
          end
        end
        if (pick >= 0) present_read(pick);
        else rvalid_o <= 1'b0;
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

      // Offer write responses in order, holding the error response of a pair
      if (pair_release) begin
        bvalid_o <= 1'b1;
        bid_o <= responses[0].id;
        bresp_o <= responses[0].resp;
      end else if (!bvalid_o || bready_i) begin
        if (response_ready() && !random.chance(stall_b)) begin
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
