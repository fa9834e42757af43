// Behavioral AXI memory for the memory manager testbench

module gna_mem_tb_axi
  import gna_pkg::*;
  import gna_mem_tb_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  int unsigned                  ready_pct_i,
    input  int unsigned                  valid_pct_i,
    input  int unsigned                  max_latency_i,
    input  logic                         aw_hold_i,
    input  logic        [AxiIdWidth-1:0] arid_i,
    input  addr_t                        araddr_i,
    input  logic        [           7:0] arlen_i,
    input  logic        [           2:0] arsize_i,
    input  logic        [           1:0] arburst_i,
    input  logic        [           3:0] arcache_i,
    input  logic        [           2:0] arprot_i,
    input  logic                         arvalid_i,
    output logic                         arready_o,
    output logic        [AxiIdWidth-1:0] rid_o,
    output beat_t                        rdata_o,
    output logic        [           1:0] rresp_o,
    output logic                         rlast_o,
    output logic                         rvalid_o,
    input  logic                         rready_i,
    input  logic        [AxiIdWidth-1:0] awid_i,
    input  addr_t                        awaddr_i,
    input  logic        [           7:0] awlen_i,
    input  logic        [           2:0] awsize_i,
    input  logic        [           1:0] awburst_i,
    input  logic        [           3:0] awcache_i,
    input  logic        [           2:0] awprot_i,
    input  logic                         awvalid_i,
    output logic                         awready_o,
    input  beat_t                        wdata_i,
    input  strb_t                        wstrb_i,
    input  logic                         wlast_i,
    input  logic                         wvalid_i,
    output logic                         wready_o,
    output logic        [AxiIdWidth-1:0] bid_o,
    output logic        [           1:0] bresp_o,
    output logic                         bvalid_o,
    input  logic                         bready_i
);

  typedef struct {
    logic [AxiIdWidth-1:0] id;
    line_t                 line;
    int unsigned           len;
    int unsigned           beat;
    longint unsigned       due;
  } read_burst_t;

  typedef struct {
    line_t       line;
    int unsigned len;
  } write_burst_t;

  typedef struct {
    line_t           line;
    logic [1:0]      resp;
    longint unsigned due;
  } write_resp_t;

  longint unsigned cycle;
  int errors;

  read_burst_t reads[$];
  logic [NumReadIds-1:0] id_busy;
  int current;
  write_burst_t aw_queue[$];
  int unsigned w_beat;
  write_resp_t b_queue[$];
  longint unsigned last_b_due;

  // Results read by the testbench
  beat_t memory[line_t];
  int unsigned read_err_sent[line_t];
  int unsigned write_err_sent[line_t];
  int unsigned region_reads[8];
  longint unsigned r_beats[8];
  longint unsigned w_beats;
  line_t w_lines[$];
  longint unsigned ar_beats[8];
  longint unsigned aw_beats[8];
  int unsigned max_reads;
  int unsigned read_bursts;
  int unsigned write_bursts;

  function automatic bit chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  function automatic int unsigned latency();
    return $urandom_range(max_latency_i, 1);
  endfunction

  function automatic void fail(string message);
    errors++;
    $display("ERROR %0t axi: %s", $time, message);
  endfunction

  function automatic void check_burst(string channel, addr_t addr, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst, logic [3:0] cache,
                                      logic [2:0] prot);
    if (addr[5:0] != '0) fail($sformatf("%s address %h not beat aligned", channel, addr));
    if (len > 8'd15) fail($sformatf("%s length %0d above 16 beats", channel, len + 1));
    if ({1'b0, addr[11:6]} + 7'(len) > 7'd63) begin
      fail($sformatf("%s burst at %h of %0d beats crosses 4 KiB", channel, addr, len + 1));
    end
    if (size != 3'd6 || burst != 2'b01 || cache != '0 || prot != '0) begin
      fail($sformatf(
           "%s attributes size %0d burst %0d cache %0d prot %0d", channel, size, burst, cache, prot
           ));
    end
  endfunction

  // Forget everything on reset
  function automatic void clear();
    reads.delete();
    aw_queue.delete();
    w_lines.delete();
    b_queue.delete();
    id_busy = '0;
    current = -1;
    w_beat = 0;
    last_b_due = 0;
    region_reads = '{default: 0};
  endfunction

  initial begin
    errors = 0;
    cycle = 0;
    w_beats = 0;
    max_reads = 0;
    read_bursts = 0;
    write_bursts = 0;
    r_beats = '{default: 0};
    ar_beats = '{default: 0};
    aw_beats = '{default: 0};
    clear();
    arready_o = 1'b0;
    rvalid_o = 1'b0;
    awready_o = 1'b0;
    wready_o = 1'b0;
    bvalid_o = 1'b0;
    rid_o = '0;
    rdata_o = '0;
    rresp_o = '0;
    rlast_o = 1'b0;
    bid_o = '0;
    bresp_o = '0;
  end

  always @(posedge clk_i) begin
    cycle++;
    if (!rst_ni) begin
      clear();
      arready_o <= 1'b0;
      rvalid_o  <= 1'b0;
      awready_o <= 1'b0;
      wready_o  <= 1'b0;
      bvalid_o  <= 1'b0;
    end else begin
      // Accept read bursts
      if (arvalid_i && arready_o) begin
        read_burst_t burst;
        check_burst("AR", araddr_i, arlen_i, arsize_i, arburst_i, arcache_i, arprot_i);
        if (id_busy[arid_i]) fail($sformatf("AR reuses ID %0d before its last beat", arid_i));
        id_busy[arid_i] = 1'b1;
        burst.id = arid_i;
        burst.line = line_t'(araddr_i >> 6);
        burst.len = int'(arlen_i) + 1;
        burst.beat = 0;
        burst.due = cycle + 64'(latency());
        reads.push_back(burst);
        region_reads[region_of(burst.line)]++;
        ar_beats[region_of(burst.line)] += 64'(burst.len);
        read_bursts++;
        if (reads.size() > max_reads) max_reads = reads.size();
      end

      // Retire the R beat just taken
      if (rvalid_o && rready_i) begin
        line_t line;
        line = reads[current].line + line_t'(reads[current].beat);
        r_beats[region_of(line)]++;
        if (read_resp(line) [1]) begin
          if (read_err_sent.exists(line)) read_err_sent[line]++;
          else read_err_sent[line] = 1;
        end
        reads[current].beat++;
        if (reads[current].beat == reads[current].len) begin
          id_busy[reads[current].id] = 1'b0;
          region_reads[region_of(reads[current].line)]--;
          reads.delete(current);
        end
        current = -1;
      end

      // Offer a beat of any due burst, so bursts interleave
      if (!rvalid_o || rready_i) begin
        int due[$];
        due.delete();
        for (int i = 0; i < reads.size(); i++) begin
          if (reads[i].due <= cycle) due.push_back(i);
        end
        if (due.size() != 0 && chance(valid_pct_i)) begin
          line_t line;
          current = due[$urandom_range(due.size()-1)];
          line = reads[current].line + line_t'(reads[current].beat);
          rvalid_o <= 1'b1;
          rid_o <= reads[current].id;
          rdata_o <= read_data(line);
          rresp_o <= read_resp(line);
          rlast_o <= (reads[current].beat + 1 == reads[current].len);
        end else begin
          rvalid_o <= 1'b0;
          rid_o <= 'x;
          rdata_o <= 'x;
          rresp_o <= 'x;
          rlast_o <= 1'bx;
        end
      end

      // Accept write bursts
      if (awvalid_i && awready_o) begin
        write_burst_t burst;
        check_burst("AW", awaddr_i, awlen_i, awsize_i, awburst_i, awcache_i, awprot_i);
        if (awid_i != '0) fail($sformatf("AW with ID %0d", awid_i));
        burst.line = line_t'(awaddr_i >> 6);
        burst.len  = int'(awlen_i) + 1;
        aw_queue.push_back(burst);
        aw_beats[region_of(burst.line)] += 64'(burst.len);
        write_bursts++;
      end

      // Store write beats and check them against the expected pattern
      if (wvalid_i && aw_queue.size() == 0 && !awvalid_i) begin
        fail("WVALID before its AWVALID");
      end
      if (wvalid_i && wready_o) begin
        if (aw_queue.size() == 0) begin
          fail("W beat without an accepted AW");
        end else begin
          line_t line;
          beat_t mask;
          line = aw_queue[0].line + line_t'(w_beat);
          mask = strobe_mask(wstrb_i);
          w_beats++;
          w_lines.push_back(line);
          if (wstrb_i != write_strb(line)) fail($sformatf("W strobes wrong at line %h", line));
          if ((wdata_i & mask) != (write_data(line) & mask)) begin
            fail($sformatf("W data wrong at line %h", line));
          end
          if (!memory.exists(line)) memory[line] = '0;
          memory[line] = (memory[line] & ~mask) | (wdata_i & mask);
          if (wlast_i != (w_beat + 1 == aw_queue[0].len)) begin
            fail($sformatf("WLAST wrong at beat %0d of %0d", w_beat, aw_queue[0].len));
          end
          w_beat++;
          if (w_beat == aw_queue[0].len) begin
            write_resp_t rsp;
            rsp.line = aw_queue[0].line;
            rsp.resp = write_resp(rsp.line);
            rsp.due  = cycle + 64'(latency());
            if (rsp.due < last_b_due) rsp.due = last_b_due;
            last_b_due = rsp.due;
            b_queue.push_back(rsp);
            aw_queue.pop_front();
            w_beat = 0;
          end
        end
      end
      // Return write responses in order
      if (bvalid_o && bready_i) begin
        if (b_queue[0].resp[1]) begin
          if (write_err_sent.exists(b_queue[0].line)) write_err_sent[b_queue[0].line]++;
          else write_err_sent[b_queue[0].line] = 1;
        end
        b_queue.pop_front();
      end
      if (!bvalid_o || bready_i) begin
        if (b_queue.size() != 0 && b_queue[0].due <= cycle && chance(valid_pct_i)) begin
          bvalid_o <= 1'b1;
          bid_o <= '0;
          bresp_o <= b_queue[0].resp;
        end else begin
          bvalid_o <= 1'b0;
        end
      end

      arready_o <= chance(ready_pct_i);
      awready_o <= chance(ready_pct_i) && !aw_hold_i;
      wready_o  <= chance(ready_pct_i) && (aw_queue.size() != 0);
    end
  end

  function automatic bit idle();
    return (reads.size() == 0) && (aw_queue.size() == 0) && (b_queue.size() == 0) && !rvalid_o
        && !bvalid_o;
  endfunction

endmodule
