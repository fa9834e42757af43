// Subgraph command unit testbench

module gna_subgraph_cmd_tb;
  import gna_pkg::*;
  import gna_subgraph_pkg::*;
  import gna_subgraph_regs_pkg::*;

  localparam int unsigned ResetCycles = 4;
  localparam int unsigned ResetSweepCycles = 40;
  localparam int unsigned ReadLatency = 6;
  localparam int unsigned WriteLatency = 4;
  localparam int unsigned MemEventDelay = 3;
  localparam longint TotalCycles = 200000;
  localparam longint unsigned RingBase = 40'h12_3456_7880;
  localparam longint unsigned GraphBase = 40'h05_0000_0000;

  logic clk;
  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;
  logic active;
  logic table_sweep;
  epoch_t table_epoch;
  vertex_count_t table_local_count;
  logic table_lookup;
  logic table_stash_insert;
  logic write_error;
  hop_t write_error_hop;
  logic write_edge_error;

  gna_sg_ctrl_if ctrl_bus ();
  gna_sg_local_if result_bus ();
  gna_mem_ctrl_if #(.NumReaders(3)) mem_bus ();
  gna_rd_if desc_bus ();
  gna_wr_if status_bus ();

  gna_subgraph_cmd dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .psel_i              (psel),
      .penable_i           (penable),
      .pwrite_i            (pwrite),
      .paddr_i             (paddr),
      .pwdata_i            (pwdata),
      .pstrb_i             (4'hF),
      .pprot_i             (3'd0),
      .pready_o            (pready),
      .prdata_o            (prdata),
      .pslverr_o           (pslverr),
      .irq_o               (irq),
      .active_o            (active),
      .ctrl                (ctrl_bus),
      .result              (result_bus),
      .table_sweep_i       (table_sweep),
      .table_epoch_i       (table_epoch),
      .table_local_count_i (table_local_count),
      .table_lookup_i      (table_lookup),
      .table_stash_insert_i(table_stash_insert),
      .write_error_i       (write_error),
      .write_error_hop_i   (write_error_hop),
      .write_edge_error_i  (write_edge_error),
      .mem_ctrl            (mem_bus),
      .desc_rd             (desc_bus),
      .status_wr           (status_bus)
  );

  // Read-only registers
  logic [11:0] read_only[$] = '{SgRegId, SgRegStatus, SgRegRingHead, SgRegErrCode, SgRegErrAddrLo,
                                SgRegErrAddrHi, SgRegErrIndex, SgRegCounterBase,
                                SgRegCounterBase + 12'h028};

  // Test bookkeeping
  string test;
  int errors;
  int tests_run;
  int tests_failed;
  longint cycle = 0;
  longint test_start;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > TotalCycles) begin
      $display("FAIL %s: watchdog after %0d cycles", test, cycle);
      $display("FAIL gna_subgraph_cmd_tb: watchdog");
      $finish;
    end
  end

  function automatic void fail(input string message);
    errors++;
    $display("ERROR %s at cycle %0d: %s", test, cycle, message);
  endfunction

  task automatic check_equal(input string what, input longint unsigned got,
                             input longint unsigned expected);
    if (got !== expected) begin
      fail($sformatf("%s is 0x%0h, expected 0x%0h", what, got, expected));
    end
  endtask

  // Memory of 64-byte lines, and read lines that answer with an error
  beat_t lines[longint unsigned];
  bit failing_lines[longint unsigned];
  bit status_fails;

  function automatic void write_word(input longint unsigned addr, input logic [31:0] value);
    longint unsigned line;
    beat_t data;
    line = addr >> 6;
    data = lines.exists(line) ? lines[line] : '0;
    data[(addr[5:2])*32+:32] = value;
    lines[line] = data;
  endfunction

  function automatic logic [31:0] read_word(input longint unsigned addr);
    longint unsigned line;
    line = addr >> 6;
    if (!lines.exists(line)) return 32'd0;
    return lines[line][(addr[5:2])*32+:32];
  endfunction

  // Descriptor reads: fixed latency, one beat a cycle. The models take the
  // handshakes at the rising edge and update their queues at the falling
  // edge, so no output that the unit samples changes at the rising edge.
  typedef struct {
    longint due;
    longint unsigned line;
    int unsigned beat;
  } read_beat_t;

  read_beat_t read_queue[$];
  longint rd_addr_due[$];
  longint rd_beat_due[$];
  logic desc_req_taken;
  addr_t desc_req_addr;
  int unsigned desc_req_beats;
  logic desc_rsp_taken;

  assign desc_bus.req_ready = rst_n;

  always @(posedge clk) begin
    desc_req_taken <= rst_n && desc_bus.req_valid && desc_bus.req_ready;
    desc_req_addr  <= desc_bus.req_addr;
    desc_req_beats <= desc_bus.req_beats_m1 + 1;
    desc_rsp_taken <= rst_n && desc_bus.rsp_valid;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      read_queue.delete();
      rd_addr_due.delete();
      rd_beat_due.delete();
    end else begin
      if (desc_req_taken) begin
        for (int unsigned beat = 0; beat < desc_req_beats; beat++) begin
          read_queue.push_back('{cycle + ReadLatency + beat, (desc_req_addr >> 6) + beat, beat});
        end
        rd_addr_due.push_back(cycle);
      end
      if (desc_rsp_taken) begin
        void'(read_queue.pop_front());
        rd_beat_due.push_back(cycle + MemEventDelay - 1);
      end
      if ((rd_addr_due.size() != 0) && (rd_addr_due[0] < cycle)) void'(rd_addr_due.pop_front());
      if ((rd_beat_due.size() != 0) && (rd_beat_due[0] < cycle)) void'(rd_beat_due.pop_front());
    end
  end

  always_comb begin
    desc_bus.rsp_valid = 1'b0;
    desc_bus.rsp_data = '0;
    desc_bus.rsp_tag = '0;
    desc_bus.rsp_beat = '0;
    desc_bus.rsp_err = 1'b0;
    if ((read_queue.size() != 0) && (read_queue[0].due <= cycle)) begin
      desc_bus.rsp_valid = 1'b1;
      desc_bus.rsp_beat = BeatIndexWidth'(read_queue[0].beat);
      desc_bus.rsp_data = lines.exists(read_queue[0].line) ? lines[read_queue[0].line] : '0;
      desc_bus.rsp_err = failing_lines.exists(read_queue[0].line);
    end
  end

  // Status writes: merged by strobe, answered after a fixed latency
  longint unsigned write_addr_q[$];
  longint write_due[$];
  int status_writes;
  longint unsigned err_line_q;
  logic status_req_taken;
  addr_t status_req_addr;
  logic status_data_taken;
  beat_t status_data;
  strb_t status_strb;
  logic status_rsp_taken;

  assign status_bus.req_ready  = rst_n;
  assign status_bus.data_ready = rst_n && (write_addr_q.size() != 0);

  always @(posedge clk) begin
    status_req_taken <= rst_n && status_bus.req_valid && status_bus.req_ready;
    status_req_addr <= status_bus.req_addr;
    status_data_taken <= rst_n && status_bus.data_valid && status_bus.data_ready;
    status_data <= status_bus.data;
    status_strb <= status_bus.strb;
    status_rsp_taken <= rst_n && status_bus.rsp_valid;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      write_addr_q.delete();
      write_due.delete();
      status_writes = 0;
    end else begin
      if (status_data_taken) begin
        if (!status_fails) begin
          for (int unsigned byte_index = 0; byte_index < BeatBytes; byte_index++) begin
            if (status_strb[byte_index]) begin
              beat_t data;
              data = lines.exists(write_addr_q[0] >> 6) ? lines[write_addr_q[0]>>6] : '0;
              data[byte_index*8+:8] = status_data[byte_index*8+:8];
              lines[write_addr_q[0]>>6] = data;
            end
          end
        end
        status_writes++;
        write_due.push_back(cycle + WriteLatency);
        void'(write_addr_q.pop_front());
      end
      if (status_req_taken) begin
        write_addr_q.push_back(status_req_addr);
        err_line_q = status_req_addr;
      end
      if (status_rsp_taken) begin
        void'(write_due.pop_front());
      end
    end
  end

  always_comb begin
    status_bus.rsp_valid = 1'b0;
    if (write_due.size() != 0) status_bus.rsp_valid = (write_due[0] <= cycle);
    status_bus.rsp_err = status_fails;
  end

  // Memory interface reports, and the events of a client read that a test plays
  logic mem_err_valid;
  logic [6:0] client_ids;
  logic client_addr;
  logic client_beat;
  logic [1:0] client_reader;
  logic client_write_beat;
  err_code_e mem_err_code;
  client_e mem_err_client;
  addr_t mem_err_addr;

  always_comb begin
    mem_bus.rd_idle = (read_queue.size() == 0);
    mem_bus.wr_idle = (write_addr_q.size() == 0) && (write_due.size() == 0);
    mem_bus.err_valid = mem_err_valid;
    mem_bus.err_code = mem_err_code;
    mem_bus.err_client = mem_err_client;
    mem_bus.err_addr = mem_err_addr;
    mem_bus.err_tag = '0;
    mem_bus.ids_in_use = client_ids;
    mem_bus.rd_addr_valid = client_addr;
    mem_bus.rd_addr_client = client_addr ? 2'd1 : 2'd0;
    mem_bus.rd_beat_valid = client_beat;
    mem_bus.rd_beat_client = client_beat ? client_reader : 2'd0;
    if (rd_addr_due.size() != 0) begin
      if (rd_addr_due[0] == cycle) mem_bus.rd_addr_valid = 1'b1;
    end
    if (rd_beat_due.size() != 0) begin
      if (rd_beat_due[0] == cycle) mem_bus.rd_beat_valid = 1'b1;
    end
    mem_bus.wr_beat_valid = client_write_beat;
  end

  // Report a failing descriptor beat as the memory interface does, with the
  // beat's response, or an error report that a test places
  logic inject_err;
  client_e inject_client;
  addr_t inject_addr;

  always_comb begin
    mem_err_valid = 1'b0;
    mem_err_code = ERR_RD_SLVERR;
    mem_err_client = CLIENT_DESC;
    mem_err_addr = '0;
    if (inject_err) begin
      mem_err_valid = 1'b1;
      mem_err_client = inject_client;
      mem_err_addr = inject_addr;
    end else if (desc_bus.rsp_valid && desc_bus.rsp_err) begin
      mem_err_valid = 1'b1;
      mem_err_addr = addr_t'(read_queue[0].line << 6);
    end else if (status_bus.rsp_valid && status_bus.rsp_err) begin
      mem_err_valid = 1'b1;
      mem_err_code = ERR_WR_DECERR;
      mem_err_client = CLIENT_STATUS;
      mem_err_addr = addr_t'(err_line_q);
    end
  end

  // Table and units
  logic write_busy;
  int starts;
  int batch_ends;
  int finishes;

  assign ctrl_bus.walk_idle = 1'b1;
  assign ctrl_bus.fetch_idle = 1'b1;
  assign ctrl_bus.write_idle = !write_busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      table_epoch <= '0;
      table_local_count <= '0;
      starts <= 0;
      batch_ends <= 0;
      finishes <= 0;
    end else begin
      if (ctrl_bus.start) begin
        table_epoch <= (table_epoch == 4'd15) ? 4'd1 : table_epoch + 4'd1;
        table_local_count <= '0;
        starts <= starts + 1;
      end else if (result_bus.valid && result_bus.fresh) begin
        table_local_count <= table_local_count + 1'b1;
      end
      if (ctrl_bus.batch_end) batch_ends <= batch_ends + 1;
      if (ctrl_bus.finish) finishes <= finishes + 1;
    end
  end

  // Sweep after reset, as the table does
  initial begin
    table_sweep = 1'b1;
    wait (rst_n);
    repeat (ResetSweepCycles) @(posedge clk);
    table_sweep <= 1'b0;
  end

  // APB phases: a setup phase at the next falling edge, and an access phase
  task automatic apb_setup(input logic write, input logic [11:0] addr, input logic [31:0] data);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    if (write) pwdata = data;
  endtask

  task automatic apb_access(input logic [11:0] addr, output logic [31:0] data, output logic error);
    @(negedge clk);
    penable = 1'b1;
    #0.5;
    if (!pready) fail($sformatf("pready low in the access to 0x%03h", addr));
    data  = prdata;
    error = pslverr;
  endtask

  task automatic apb_idle();
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  // APB accesses, each in two cycles
  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           output logic error);
    logic [31:0] unused_data;
    apb_setup(1'b1, addr, data);
    apb_access(addr, unused_data, error);
    apb_idle();
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output logic error);
    apb_setup(1'b0, addr, '0);
    apb_access(addr, data, error);
    apb_idle();
  endtask

  // Write, then read with the read's setup phase in the cycle after the
  // write's access phase
  task automatic write_then_read(input logic [11:0] write_addr, input logic [31:0] write_data,
                                 input logic [11:0] read_addr, output logic [31:0] data);
    logic [31:0] unused_data;
    logic error;
    apb_setup(1'b1, write_addr, write_data);
    apb_access(write_addr, unused_data, error);
    if (error) fail($sformatf("pslverr on a write to 0x%03h", write_addr));
    apb_setup(1'b0, read_addr, '0);
    apb_access(read_addr, data, error);
    if (error) fail($sformatf("pslverr on a read of 0x%03h", read_addr));
    apb_idle();
  endtask

  task automatic expect_after_write(input logic [11:0] write_addr, input logic [31:0] write_data,
                                    input logic [11:0] read_addr, input logic [31:0] expected,
                                    input logic [31:0] mask = '1);
    logic [31:0] data;
    write_then_read(write_addr, write_data, read_addr, data);
    if ((data & mask) !== (expected & mask)) begin
      fail($sformatf("0x%03h reads 0x%08h after 0x%08h to 0x%03h, expected 0x%08h (mask 0x%08h)",
                     read_addr, data, write_data, write_addr, expected, mask));
    end
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data);
    logic error;
    apb_write(addr, data, error);
    if (error) fail($sformatf("pslverr on a write to 0x%03h", addr));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask = '1);
    logic [31:0] data;
    logic error;
    apb_read(addr, data, error);
    if (error) fail($sformatf("pslverr on a read of 0x%03h", addr));
    if ((data & mask) !== (expected & mask)) begin
      fail($sformatf("register 0x%03h reads 0x%08h, expected 0x%08h (mask 0x%08h)", addr, data,
                     expected, mask));
    end
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    logic error;
    apb_read(addr, data, error);
    if (error) fail($sformatf("pslverr on a read of 0x%03h", addr));
  endtask

  // Descriptor builder
  typedef struct {
    int unsigned hops;
    bit edge_weight_en;
    int unsigned seeds;
    int unsigned capacity;
    longint unsigned vertex_count;
    int unsigned fanout[3];
    longint unsigned edge_capacity[3];
  } desc_fields_t;

  function automatic desc_fields_t default_fields();
    desc_fields_t fields;
    fields.hops = 2;
    fields.edge_weight_en = 1'b1;
    fields.seeds = 2;
    fields.capacity = 100;
    fields.vertex_count = 1000;
    fields.fanout = '{4, 2, 1};
    fields.edge_capacity = '{64, 64, 64};
    return fields;
  endfunction

  // Address field of array index k of the descriptor
  function automatic longint unsigned array_addr(input int unsigned index);
    return GraphBase + 64'(index) * 64'h10_0000;
  endfunction

  function automatic void write_descriptor(input int unsigned slot, input desc_fields_t fields);
    longint unsigned base;
    base = RingBase + 64'(slot) * 128;
    for (int unsigned word = 0; word < 32; word++) begin
      write_word(base + 4 * word, 32'hDEAD_0000 + word);
    end
    write_word(base + 'h00, {27'd0, fields.edge_weight_en, 2'd0, 2'(fields.hops)});
    write_word(base + 'h04, {1'b0, 15'(fields.capacity), 3'd0, 13'(fields.seeds)});
    write_word(base + 'h08, 32'(fields.vertex_count));
    for (int unsigned index = 0; index < 6; index++) begin
      write_word(base + 'h0C + 4 * index, 32'(array_addr(index) >> 8));
    end
    for (int unsigned hop = 0; hop < 3; hop++) begin
      write_word(base + 'h24 + 'h14 * hop, 32'h1000 + hop);
      write_word(base + 'h28 + 'h14 * hop, {4'hF, 20'(fields.edge_capacity[hop]), 2'b11,
                                            6'(fields.fanout[hop])});
      for (int unsigned index = 0; index < 3; index++) begin
        write_word(base + 'h2C + 'h14 * hop + 4 * index,
                   32'(array_addr(6 + 3 * hop + index) >> 8));
      end
    end
  endfunction

  function automatic longint unsigned desc_addr(input int unsigned slot);
    return RingBase + 64'(slot) * 128;
  endfunction

  // Result stream
  task automatic send_result(input hop_t hop, input logic has_key, input logic fresh,
                             input logic row_last, input lookup_status_e status,
                             input data_err_e data_err, input logic [31:0] position);
    @(negedge clk);
    result_bus.valid = 1'b1;
    result_bus.has_key = has_key;
    result_bus.key = 24'h00_1234;
    result_bus.local_id = '0;
    result_bus.fresh = fresh;
    result_bus.status = status;
    result_bus.row_last = row_last;
    result_bus.hop = hop;
    result_bus.weight = 8'h5A;
    result_bus.position = position;
    result_bus.data_err = data_err;
    @(negedge clk);
    result_bus.valid = 1'b0;
    result_bus.fresh = 1'b0;
    result_bus.row_last = 1'b0;
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_start(input int unsigned budget);
    int unsigned waited;
    waited = 0;
    while (!ctrl_bus.start && waited < budget) begin
      @(posedge clk);
      waited++;
    end
    if (!ctrl_bus.start) fail("no batch start");
    @(posedge clk);
  endtask

  task automatic wait_irq(input int unsigned budget);
    int unsigned waited;
    waited = 0;
    while (!irq && waited < budget) begin
      @(posedge clk);
      waited++;
    end
    if (!irq) fail("no interrupt");
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    result_bus.valid = 1'b0;
    result_bus.fresh = 1'b0;
    result_bus.row_last = 1'b0;
    result_bus.has_key = 1'b0;
    result_bus.status = LookupOk;
    result_bus.data_err = DataOk;
    result_bus.hop = '0;
    result_bus.position = '0;
    result_bus.key = '0;
    result_bus.local_id = '0;
    result_bus.weight = '0;
    table_lookup = 1'b0;
    table_stash_insert = 1'b0;
    write_error = 1'b0;
    write_error_hop = '0;
    write_edge_error = 1'b0;
    write_busy = 1'b0;
    client_ids = '0;
    client_addr = 1'b0;
    client_beat = 1'b0;
    client_reader = 2'd1;
    client_write_beat = 1'b0;
    status_fails = 1'b0;
    inject_err = 1'b0;
    inject_client = CLIENT_DESC;
    inject_addr = '0;
    failing_lines.delete();
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic begin_test(input string name);
    test = name;
    errors = 0;
    test_start = cycle;
    $display("test %s: start", name);
  endtask

  task automatic end_test();
    tests_run++;
    if (errors == 0) begin
      $display("PASS %s: %0d cycles", test, cycle - test_start);
    end else begin
      tests_failed++;
      $display("FAIL %s: %0d errors", test, errors);
    end
  endtask

  // Check the status record's first two words and the error registers
  task automatic check_error(input int unsigned slot, input int unsigned code,
                             input int unsigned client, input int unsigned hop,
                             input longint unsigned addr, input bit record);
    longint unsigned record_addr;
    logic [31:0] word;
    record_addr = desc_addr(slot) + 'h60;
    if (record) begin
      word = read_word(record_addr);
      check_equal("status word 0", word, {1'b1, 7'd0, 8'(addr >> 32), 2'd0, 2'(hop), 1'b0,
                                          3'(client), 4'd0, 4'(code)});
      check_equal("status error address", read_word(record_addr + 4), 32'(addr));
    end
    expect_reg(SgRegErrCode, {18'd0, 2'(hop), 1'b0, 3'(client), 4'd0, 4'(code)});
    expect_reg(SgRegErrAddrLo, 32'(addr));
    expect_reg(SgRegErrAddrHi, 32'(addr >> 32));
    expect_reg(SgRegErrIndex, 32'(slot));
    expect_reg(SgRegStatus, 32'h2, 32'h3);
    expect_reg(SgRegIrqStatus, 32'h2);
  endtask

  // Tests
  task automatic test_reset_values();
    logic [31:0] data;
    begin_test("reset_values");
    expect_reg(SgRegId, SgBlockId);
    expect_reg(SgRegCtrl, 32'd0);
    expect_reg(SgRegStatus, 32'h0000_000C);
    for (int unsigned offset = 'h00C; offset <= 'h034; offset += 4) begin
      expect_reg(12'(offset), 32'd0);
    end
    expect_reg(SgRegArbShare, 32'h0004_0802);
    expect_reg(SgRegRdQuota, 32'h0000_3010);
    for (int unsigned index = 0; index < SgNumCounters; index++) begin
      if (index != SG_CNT_SWEEP_CYCLES) expect_reg(SgRegCounterBase + 12'(4 * index), 32'd0);
    end
    read_reg(SgRegCounterBase + 12'(4 * SG_CNT_SWEEP_CYCLES), data);
    if (data == 0) fail("SWEEP_CYCLES did not count the reset sweep");
    check_equal("irq", irq, 0);
    end_test();
  endtask

  task automatic test_unlisted_offsets();
    logic [31:0] data;
    logic error;
    int unsigned unlisted[$] = '{'h038, 'h03C, 'h048, 'h0FC, 'h150, 'h154, 'h1FC, 'h102, 'h006,
                                 'hFFC, 'h800};
    begin_test("unlisted_offsets");
    foreach (unlisted[index]) begin
      apb_read(12'(unlisted[index]), data, error);
      if (!error) fail($sformatf("no pslverr on a read of 0x%03h", unlisted[index]));
      if (data != 0) fail($sformatf("read of 0x%03h returns 0x%08h", unlisted[index], data));
      apb_write(12'(unlisted[index]), 32'hFFFF_FFFF, error);
      if (!error) fail($sformatf("no pslverr on a write of 0x%03h", unlisted[index]));
    end
    for (int unsigned offset = 0; offset < 'h150; offset += 4) begin
      if (offset inside {'h038, 'h03C} || (offset >= 'h048 && offset < 'h100)) continue;
      apb_read(12'(offset), data, error);
      if (error) fail($sformatf("pslverr on a read of listed 0x%03h", offset));
    end
    expect_reg(SgRegCtrl, 32'd0);
    expect_reg(SgRegRingBaseLo, 32'd0);
    end_test();
  endtask

  task automatic test_register_fields();
    logic error;
    begin_test("register_fields");
    write_reg(SgRegRingBaseLo, 32'hFFFF_FFFF);
    expect_reg(SgRegRingBaseLo, 32'hFFFF_FF80);
    write_reg(SgRegRingBaseHi, 32'hFFFF_FFFF);
    expect_reg(SgRegRingBaseHi, 32'h0000_00FF);
    write_reg(SgRegRingSize, 32'hFFFF_FFFF);
    expect_reg(SgRegRingSize, 32'h0000_FFFF);
    write_reg(SgRegRingTail, 32'hFFFF_1234);
    expect_reg(SgRegRingTail, 32'h0000_1234);
    expect_reg(SgRegStatus, 32'h0, 32'h4);
    write_reg(SgRegIrqEnable, 32'hFFFF_FFFF);
    expect_reg(SgRegIrqEnable, 32'h3);
    write_reg(SgRegArbShare, 32'hFFFF_FFFF);
    expect_reg(SgRegArbShare, 32'h00FF_FFFF);
    write_reg(SgRegRdQuota, 32'hFFFF_FFFF);
    expect_reg(SgRegRdQuota, 32'h0000_7F7F);
    check_equal("walk quota", mem_bus.rd_quota[1], 7'h7F);
    check_equal("fetch quota", mem_bus.rd_quota[2], 7'h7F);
    check_equal("descriptor quota", mem_bus.rd_quota[0], 7'd64);
    write_reg(SgRegArbShare, 32'h0003_0201);
    check_equal("walk share", mem_bus.rd_share[1], 8'd1);
    check_equal("fetch share", mem_bus.rd_share[2], 8'd2);
    check_equal("write share", mem_bus.wr_share[1], 8'd3);

    // Read-only registers ignore writes without an error
    foreach (read_only[index]) begin
      apb_write(read_only[index], 32'hFFFF_FFFF, error);
      if (error) fail($sformatf("pslverr on a write to read-only 0x%03h", read_only[index]));
    end
    expect_reg(SgRegId, SgBlockId);
    expect_reg(SgRegRingHead, 32'd0);
    expect_reg(SgRegErrCode, 32'd0);
    expect_reg(SgRegCounterBase + 12'(4 * SG_CNT_BATCHES), 32'd0);

    // CTRL keeps ENABLE only, and the strobes read zero
    write_reg(SgRegRingSize, 32'd0);
    write_reg(SgRegCtrl, 32'h0000_000F);
    expect_reg(SgRegCtrl, 32'd1);
    write_reg(SgRegCtrl, 32'd0);
    expect_reg(SgRegCtrl, 32'd0);
    write_reg(SgRegRingTail, 32'd0);
    write_reg(SgRegIrqEnable, 32'd0);
    end_test();
  endtask

  task automatic test_ring_idle();
    begin_test("ring_idle");
    write_reg(SgRegRingBaseLo, 32'(RingBase));
    write_reg(SgRegRingTail, 32'd1);
    write_reg(SgRegCtrl, 32'd1);
    wait_cycles(40);
    check_equal("status writes with RING_SIZE 0", status_writes, 0);
    check_equal("descriptor reads with RING_SIZE 0", read_queue.size(), 0);
    expect_reg(SgRegStatus, 32'h0, 32'h7);
    write_reg(SgRegCtrl, 32'd0);
    write_reg(SgRegRingTail, 32'd0);
    expect_reg(SgRegStatus, 32'h4, 32'h7);
    end_test();
  endtask

  // An invalid descriptor ends with error 7 and no start; a border case of
  // each field is valid
  task automatic test_invalid_descriptors();
    desc_fields_t fields;
    desc_fields_t cases[$];
    desc_fields_t borders[$];
    int unsigned slot;
    logic [31:0] head;
    int starts_before;
    begin_test("invalid_descriptors");

    fields = default_fields(); fields.hops = 0; cases.push_back(fields);
    fields = default_fields(); fields.seeds = 0; cases.push_back(fields);
    fields = default_fields(); fields.seeds = 4097; cases.push_back(fields);
    fields = default_fields(); fields.capacity = 0; cases.push_back(fields);
    fields = default_fields(); fields.capacity = 16385; cases.push_back(fields);
    fields = default_fields(); fields.vertex_count = 0; cases.push_back(fields);
    fields = default_fields(); fields.vertex_count = 64'h100_0001; cases.push_back(fields);
    fields = default_fields(); fields.vertex_count = 64'h8000_0000; cases.push_back(fields);
    fields = default_fields(); fields.fanout[1] = 0; cases.push_back(fields);
    fields = default_fields(); fields.fanout[0] = 33; cases.push_back(fields);
    fields = default_fields(); fields.edge_capacity[1] = 524289; cases.push_back(fields);
    fields = default_fields(); fields.hops = 3; fields.fanout[2] = 63; cases.push_back(fields);

    write_reg(SgRegRingBaseLo, 32'(RingBase));
    write_reg(SgRegRingBaseHi, 32'(RingBase >> 32));
    write_reg(SgRegRingSize, 32'd4);
    write_reg(SgRegIrqEnable, 32'd3);
    foreach (cases[index]) begin
      slot = index % 4;
      write_descriptor(slot, cases[index]);
      starts_before = starts;
      write_reg(SgRegRingTail, 32'((slot + 1) % 4));
      write_reg(SgRegCtrl, 32'd1);
      wait_irq(200);
      check_equal($sformatf("starts of invalid case %0d", index), starts - starts_before, 0);
      check_error(slot, 7, 7, 0, desc_addr(slot), 1);
      check_equal("status n(0), n(1)", read_word(desc_addr(slot) + 'h68), 0);
      check_equal("status edges of hop 1", read_word(desc_addr(slot) + 'h70), 0);
      expect_reg(SgRegRingHead, 32'((slot + 1) % 4));
      expect_reg(SgRegStatus, 32'h6, 32'h7);

      // Clear the interrupt by writing one and the error by CLEAR_ERROR
      write_reg(SgRegIrqStatus, 32'h1);
      check_equal("irq after clearing DONE only", irq, 1);
      write_reg(SgRegIrqStatus, 32'h2);
      check_equal("irq after clearing ERROR", irq, 0);
      write_reg(SgRegCtrl, 32'h5);
      expect_reg(SgRegErrCode, 32'd0);
      expect_reg(SgRegStatus, 32'h4, 32'h7);
    end

    // Largest values of every field are valid
    fields = default_fields();
    fields.hops = 3;
    fields.seeds = 4096;
    fields.capacity = 16384;
    fields.vertex_count = 64'h100_0000;
    fields.fanout = '{32, 1, 32};
    fields.edge_capacity = '{524288, 0, 524288};
    read_reg(SgRegRingHead, head);
    slot = head;
    write_descriptor(slot, fields);
    starts_before = starts;
    write_reg(SgRegRingTail, 32'((slot + 1) % 4));
    wait_start(200);
    check_equal("starts of the border case", starts - starts_before, 1);
    check_equal("hops of the border case", ctrl_bus.cfg.hops, 3);
    check_equal("seeds of the border case", ctrl_bus.cfg.seed_count, 4096);
    check_equal("vertex count of the border case", ctrl_bus.cfg.vertex_count, 64'h100_0000);
    check_equal("edge capacity of hop 3", ctrl_bus.cfg.hop[2].edge_capacity, 524288);
    check_equal("column index address of hop 2", ctrl_bus.cfg.hop[1].col_idx_addr,
                array_addr(10));

    // Abort it to leave the ring as it was
    write_reg(SgRegCtrl, 32'h3);
    wait_irq(200);
    check_error(slot, 8, 6, 0, desc_addr(slot), 1);
    write_reg(SgRegIrqStatus, 32'h3);
    write_reg(SgRegCtrl, 32'h4);
    end_test();
  endtask

  // A batch of two seeds and two hops through to its status record
  task automatic test_batch_complete();
    desc_fields_t fields;
    int unsigned slot;
    logic [31:0] head;
    int ends_before;
    int finishes_before;
    begin_test("batch_complete");
    ends_before = batch_ends;
    finishes_before = finishes;
    read_reg(SgRegRingHead, head);
    slot = head;
    fields = default_fields();
    write_descriptor(slot, fields);
    write_reg(SgRegIrqEnable, 32'd3);
    write_reg(SgRegCtrl, 32'h9);
    write_reg(SgRegRingTail, 32'((slot + 1) % 4));
    wait_start(200);
    write_busy = 1'b1;
    expect_reg(SgRegStatus, 32'h1, 32'h33);
    check_equal("hops done at start", ctrl_bus.hops_done, 0);

    // Hop 0: two seeds, both new
    send_result(2'd0, 1'b1, 1'b1, 1'b1, LookupOk, DataOk, 0);
    check_equal("hops done after one seed", ctrl_bus.hops_done, 0);
    send_result(2'd0, 1'b1, 1'b1, 1'b1, LookupOk, DataOk, 1);
    check_equal("hops done after hop 0", ctrl_bus.hops_done, 1);
    check_equal("n(0)", ctrl_bus.hop_ids[0], 2);
    expect_reg(SgRegStatus, 32'h11, 32'h33);

    // Hop 1: two rows, three edges, one new vertex
    send_result(2'd1, 1'b1, 1'b0, 1'b0, LookupOk, DataOk, 10);
    send_result(2'd1, 1'b1, 1'b1, 1'b1, LookupOk, DataOk, 11);
    send_result(2'd1, 1'b1, 1'b0, 1'b1, LookupOk, DataOk, 20);
    check_equal("hops done after hop 1", ctrl_bus.hops_done, 2);
    check_equal("n(1)", ctrl_bus.hop_ids[1], 3);

    // Hop 2: three rows, one empty
    send_result(2'd2, 1'b1, 1'b1, 1'b1, LookupOk, DataOk, 30);
    send_result(2'd2, 1'b0, 1'b0, 1'b1, LookupOk, DataOk, 0);
    check_equal("finishes before the last row", finishes - finishes_before, 0);
    send_result(2'd2, 1'b1, 1'b0, 1'b1, LookupOk, DataOk, 31);
    @(negedge clk);
    check_equal("finishes", finishes - finishes_before, 1);
    check_equal("hops done after hop 2", ctrl_bus.hops_done, 3);
    check_equal("n(2)", ctrl_bus.hop_ids[2], 4);

    // The status record waits for the write unit
    wait_cycles(30);
    check_equal("status writes while the write unit is busy", write_addr_q.size(), 0);
    write_busy = 1'b0;
    wait_irq(200);
    check_equal("batch ends", batch_ends - ends_before, 1);
    check_equal("status word 0", read_word(desc_addr(slot) + 'h60), 32'h8000_0000);
    check_equal("status error address", read_word(desc_addr(slot) + 'h64), 0);
    check_equal("status n(0), n(1)", read_word(desc_addr(slot) + 'h68), {16'd3, 16'd2});
    check_equal("status n(2), n(3)", read_word(desc_addr(slot) + 'h6C), {16'd0, 16'd4});
    check_equal("status edges of hop 1", read_word(desc_addr(slot) + 'h70), 3);
    check_equal("status edges of hop 2", read_word(desc_addr(slot) + 'h74), 2);
    check_equal("status edges of hop 3", read_word(desc_addr(slot) + 'h78), 0);
    if (read_word(desc_addr(slot) + 'h7C) < 20) fail("status cycles below the batch's length");
    check_equal("descriptor word below the record", read_word(desc_addr(slot) + 'h5C),
                32'(array_addr(14) >> 8));
    expect_reg(SgRegIrqStatus, 32'h1);
    expect_reg(SgRegStatus, 32'h4, 32'h37);
    expect_reg(SgRegRingHead, 32'((slot + 1) % 4));
    expect_reg(SgRegCounterBase + 12'(4 * SG_CNT_BATCHES), 1);
    expect_reg(SgRegCounterBase + 12'(4 * SG_CNT_LOCAL_IDS_0), 2);
    expect_reg(SgRegCounterBase + 12'(4 * SG_CNT_LOCAL_IDS_1), 1);
    expect_reg(SgRegCounterBase + 12'(4 * SG_CNT_LOCAL_IDS_2), 1);
    expect_reg(SgRegCounterBase + 12'(4 * SG_CNT_EDGES_1), 3);
    expect_reg(SgRegCounterBase + 12'(4 * SG_CNT_EDGES_2), 2);
    expect_reg(SgRegCounterBase + 12'(4 * SG_CNT_RD_BYTES_DESC), 128);
    write_reg(SgRegIrqStatus, 32'h1);
    check_equal("irq after W1C", irq, 0);
    end_test();
  endtask

  // A column index out of range in hop 1 stops the batch within two cycles
  task automatic test_data_error();
    desc_fields_t fields;
    int unsigned slot;
    logic [31:0] head;
    longint stop_cycle;
    longint item_cycle;
    int finishes_before;
    begin_test("data_error");
    finishes_before = finishes;
    read_reg(SgRegRingHead, head);
    slot = head;
    fields = default_fields();
    write_descriptor(slot, fields);
    write_reg(SgRegRingTail, 32'((slot + 1) % 4));
    wait_start(200);
    write_busy = 1'b1;
    send_result(2'd0, 1'b1, 1'b1, 1'b1, LookupOk, DataOk, 0);
    send_result(2'd0, 1'b1, 1'b1, 1'b1, LookupOk, DataOk, 1);
    send_result(2'd1, 1'b1, 1'b1, 1'b0, LookupOk, DataOk, 7);
    item_cycle = cycle;
    fork
      send_result(2'd1, 1'b0, 1'b0, 1'b0, LookupOk, DataRange, 32'h4000_0005);
      begin
        while (!ctrl_bus.stop) @(posedge clk);
        stop_cycle = cycle;
      end
    join
    if (stop_cycle - item_cycle > 4) fail($sformatf("stop %0d cycles after the item",
                                                     stop_cycle - item_cycle));
    wait_cycles(20);
    write_busy = 1'b0;
    wait_irq(200);
    check_error(slot, 5, 2, 1, (array_addr(2) + 64'h1_0000_0014) & 64'hFF_FFFF_FFFF, 1);
    check_equal("status n(0), n(1)", read_word(desc_addr(slot) + 'h68), {16'd3, 16'd2});
    check_equal("finishes of a stopped batch", finishes - finishes_before, 0);
    write_reg(SgRegIrqStatus, 32'h3);
    write_reg(SgRegCtrl, 32'h5);
    end_test();
  endtask

  // A failed descriptor fetch writes no status record
  task automatic test_fetch_error();
    int unsigned slot;
    logic [31:0] head;
    int writes_before;
    int starts_before;
    begin_test("fetch_error");
    read_reg(SgRegRingHead, head);
    slot = head;
    write_descriptor(slot, default_fields());
    failing_lines[(desc_addr(slot) >> 6) + 1] = 1'b1;
    writes_before = status_writes;
    starts_before = starts;
    write_reg(SgRegRingTail, 32'((slot + 1) % 4));
    wait_irq(200);
    check_equal("status writes", status_writes, writes_before);
    check_equal("starts", starts - starts_before, 0);
    check_error(slot, 1, 0, 0, desc_addr(slot) + 64, 0);
    expect_reg(SgRegRingHead, 32'((slot + 1) % 4));
    failing_lines.delete();
    write_reg(SgRegIrqStatus, 32'h3);
    write_reg(SgRegCtrl, 32'h5);
    end_test();
  endtask

  // A failed status write is reported with client 5
  task automatic test_status_error();
    int unsigned slot;
    logic [31:0] head;
    begin_test("status_error");
    read_reg(SgRegRingHead, head);
    slot = head;
    write_descriptor(slot, default_fields());
    status_fails = 1'b1;
    write_reg(SgRegRingTail, 32'((slot + 1) % 4));
    wait_start(200);
    send_result(2'd0, 1'b1, 1'b1, 1'b1, LookupOk, DataOk, 0);
    write_reg(SgRegCtrl, 32'h3);
    wait_irq(400);
    status_fails = 1'b0;
    check_error(slot, 8, 6, 0, desc_addr(slot), 0);
    write_reg(SgRegIrqStatus, 32'h3);
    write_reg(SgRegCtrl, 32'h5);

    // Without an earlier error the status write's own failure is kept
    read_reg(SgRegRingHead, head);
    slot = head;
    write_descriptor(slot, default_fields());
    status_fails = 1'b1;
    write_reg(SgRegRingTail, 32'((slot + 1) % 4));
    wait_start(200);
    send_result(2'd0, 1'b1, 1'b1, 1'b1, LookupOk, DataOk, 0);
    send_result(2'd0, 1'b1, 1'b1, 1'b1, LookupOk, DataOk, 1);
    for (int unsigned row = 0; row < 2; row++) begin
      send_result(2'd1, 1'b1, 1'b0, 1'b1, LookupOk, DataOk, row);
    end
    for (int unsigned row = 0; row < 2; row++) begin
      send_result(2'd2, 1'b1, 1'b0, 1'b1, LookupOk, DataOk, row);
    end
    wait_irq(400);
    status_fails = 1'b0;
    check_error(slot, 4, 5, 0, desc_addr(slot) + 64, 0);
    write_reg(SgRegIrqStatus, 32'h3);
    write_reg(SgRegCtrl, 32'h5);
    end_test();
  endtask

  // Write ABORT and report a read error lag cycles after its access phase, as
  // gna_mem reports a response taken at the ports MemErrLatency cycles earlier
  task automatic abort_with_read_error(input int unsigned lag, input client_e client,
                                       input addr_t addr, output bit in_fetch);
    logic error;
    fork
      apb_write(SgRegCtrl, 32'h3, error);
      begin
        wait (psel && penable);
        in_fetch = dut.busy && !(&dut.beats_seen_q);
        repeat (lag) @(negedge clk);
        inject_client = client;
        inject_addr = addr;
        inject_err = 1'b1;
        @(negedge clk);
        inject_err = 1'b0;
      end
    join
    if (error) fail("pslverr on the ABORT write");
  endtask

  // A read error taken at the ports up to the ABORT's access phase is the
  // first error, and one taken after it is a later error
  task automatic test_abort_order();
    int unsigned slot;
    logic [31:0] head;
    addr_t addr;
    int writes_before;
    int starts_before;
    bit in_fetch;
    begin_test("abort_order");
    for (int unsigned lag = 0; lag <= MemErrLatency + 1; lag++) begin
      read_reg(SgRegRingHead, head);
      slot = head;
      addr = addr_t'(array_addr(2) + 64'(lag) * 64);
      write_descriptor(slot, default_fields());
      write_reg(SgRegRingTail, 32'((slot + 1) % 4));
      wait_start(200);
      send_result(2'd0, 1'b1, 1'b1, 1'b1, LookupOk, DataOk, 0);
      abort_with_read_error(lag, CLIENT_EDGE, addr, in_fetch);
      if (in_fetch) fail("the ABORT meets the fetch");
      wait_irq(400);
      $display("test abort_order: read error %0d cycles after the ABORT's access phase", lag);
      if (lag <= MemErrLatency) begin
        check_error(slot, 1, 1, 0, addr, 1);
      end else begin
        check_error(slot, 8, 6, 0, desc_addr(slot), 1);
      end
      write_reg(SgRegIrqStatus, 32'h3);
      write_reg(SgRegCtrl, 32'h5);
    end

    // The same during the fetch: a descriptor read error ahead of the abort
    // fails the fetch, so no status record is written
    for (int unsigned lag = 0; lag <= MemErrLatency + 1; lag += MemErrLatency + 1) begin
      read_reg(SgRegRingHead, head);
      slot = head;
      addr = addr_t'(desc_addr(slot) + 64);
      write_descriptor(slot, default_fields());
      writes_before = status_writes;
      starts_before = starts;
      write_reg(SgRegRingTail, 32'((slot + 1) % 4));
      abort_with_read_error(lag, CLIENT_DESC, addr, in_fetch);
      if (!in_fetch) fail("the ABORT misses the fetch");
      wait_irq(400);
      $display("test abort_order: descriptor read error %0d cycles after the ABORT", lag);
      check_equal("starts", starts - starts_before, 0);
      if (lag <= MemErrLatency) begin
        check_equal("status writes", status_writes, writes_before);
        check_error(slot, 1, 0, 0, addr, 0);
      end else begin
        check_equal("status writes", status_writes, writes_before + 1);
        check_error(slot, 8, 6, 0, desc_addr(slot), 1);
      end
      expect_reg(SgRegRingHead, 32'((slot + 1) % 4));
      write_reg(SgRegIrqStatus, 32'h3);
      write_reg(SgRegCtrl, 32'h5);
    end
    end_test();
  endtask

  // One client read in a batch: its span runs from the address to the last
  // beat, and the lookups before and after it are not span lookups
  task automatic test_span_counters();
    int unsigned slot;
    logic [31:0] head;
    int unsigned span;
    int unsigned id_use;
    int unsigned span_lookups;
    int unsigned limit_use;
    int unsigned lookups;
    int unsigned address_step;
    int unsigned last_step;
    int unsigned lookup_steps[$] = '{0, 5, 22, 27};
    begin_test("span_counters");
    address_step = 2;
    last_step = 22;
    read_reg(SgRegRingHead, head);
    slot = head;
    write_descriptor(slot, default_fields());
    write_reg(SgRegCtrl, 32'h9);
    write_reg(SgRegRingTail, 32'((slot + 1) % 4));
    wait_start(200);
    span = 0;
    id_use = 0;
    span_lookups = 0;
    limit_use = 0;
    lookups = 0;
    for (int unsigned step = 0; step < 32; step++) begin
      @(negedge clk);
      client_addr = (step == address_step + 1);
      client_ids = ((step > address_step) && (step <= last_step)) ? 7'd1 : 7'd0;
      client_beat = (step == 12 + 3) || (step == last_step + 3);
      table_lookup = (step inside {lookup_steps});
      if (table_lookup) lookups++;
      if ((step >= address_step) && (step <= last_step)) begin
        span++;
        id_use += client_ids;
        span_lookups += table_lookup;
        limit_use += table_lookup ? 64 : client_ids;
      end
    end
    @(negedge clk);
    client_addr = 1'b0;
    client_ids = '0;
    client_beat = 1'b0;
    table_lookup = 1'b0;
    write_reg(SgRegCtrl, 32'h3);
    wait_irq(200);
    expect_reg(SgRegCounterBase + 12'(4 * SG_CNT_SPAN_CYCLES), span);
    expect_reg(SgRegCounterBase + 12'(4 * SG_CNT_ID_USE), id_use);
    expect_reg(SgRegCounterBase + 12'(4 * SG_CNT_SPAN_LOOKUPS), span_lookups);
    expect_reg(SgRegCounterBase + 12'(4 * SG_CNT_LIMIT_USE), limit_use);
    expect_reg(SgRegCounterBase + 12'(4 * SG_CNT_LOOKUPS), lookups);
    expect_reg(SgRegCounterBase + 12'(4 * SG_CNT_RD_BYTES_WALK), 128);
    expect_reg(SgRegCounterBase + 12'(4 * SG_CNT_RD_BYTES_DESC), 128);
    expect_reg(SgRegCounterBase + 12'(4 * SG_CNT_BATCHES), 1);
    write_reg(SgRegIrqStatus, 32'h3);
    write_reg(SgRegCtrl, 32'h5);
    end_test();
  endtask

  // A three-hop batch in which every counter counts, through to its status
  // record
  task automatic run_counting_batch();
    desc_fields_t fields;
    int unsigned slot;
    logic [31:0] head;
    read_reg(SgRegRingHead, head);
    slot = head;
    fields = default_fields();
    fields.hops = 3;
    write_descriptor(slot, fields);
    write_reg(SgRegRingTail, 32'((slot + 1) % 4));
    wait_start(200);
    write_busy = 1'b1;
    fork
      begin
        for (int unsigned step = 0; step < 24; step++) begin
          @(negedge clk);
          client_addr = (step == 3);
          client_ids = ((step > 3) && (step <= 16)) ? 7'd2 : 7'd0;
          client_beat = (step == 10) || (step == 19);
          client_reader = (step == 19) ? 2'd2 : 2'd1;
          client_write_beat = (step == 6);
          table_lookup = (step == 8);
          table_stash_insert = (step == 9);
          table_sweep = (step == 12);
        end
        @(negedge clk);
        client_addr = 1'b0;
        client_ids = '0;
        client_beat = 1'b0;
        client_reader = 2'd1;
        client_write_beat = 1'b0;
        table_lookup = 1'b0;
        table_stash_insert = 1'b0;
        table_sweep = 1'b0;
      end
      begin
        send_result(2'd0, 1'b1, 1'b1, 1'b1, LookupOk, DataOk, 0);
        send_result(2'd0, 1'b1, 1'b1, 1'b1, LookupOk, DataOk, 1);
        send_result(2'd1, 1'b1, 1'b0, 1'b0, LookupOk, DataOk, 10);
        send_result(2'd1, 1'b1, 1'b1, 1'b1, LookupOk, DataOk, 11);
        send_result(2'd1, 1'b1, 1'b0, 1'b1, LookupOk, DataOk, 20);
        send_result(2'd2, 1'b1, 1'b1, 1'b1, LookupOk, DataOk, 30);
        send_result(2'd2, 1'b0, 1'b0, 1'b1, LookupOk, DataOk, 0);
        send_result(2'd2, 1'b1, 1'b0, 1'b1, LookupOk, DataOk, 31);
        send_result(2'd3, 1'b1, 1'b1, 1'b1, LookupOk, DataOk, 40);
        send_result(2'd3, 1'b1, 1'b0, 1'b1, LookupOk, DataOk, 41);
        send_result(2'd3, 1'b0, 1'b0, 1'b1, LookupOk, DataOk, 0);
        send_result(2'd3, 1'b1, 1'b0, 1'b1, LookupOk, DataOk, 42);
      end
    join
    write_busy = 1'b0;
    wait_irq(200);
    expect_reg(SgRegIrqStatus, 32'h1);
  endtask

  // A batch stopped by ABORT, which leaves an error to clear
  task automatic run_aborted_batch();
    int unsigned slot;
    logic [31:0] head;
    read_reg(SgRegRingHead, head);
    slot = head;
    write_descriptor(slot, default_fields());
    write_reg(SgRegRingTail, 32'((slot + 1) % 4));
    wait_start(200);
    write_reg(SgRegCtrl, 32'h3);
    wait_irq(200);
    check_error(slot, 8, 6, 0, desc_addr(slot), 1);
  endtask

  // Every counter reads zero in the transfer right after a CLEAR_COUNTERS
  // write, having counted before it
  task automatic test_clear_then_read();
    logic [11:0] addr;
    logic [31:0] data;
    begin_test("clear_then_read");
    write_reg(SgRegIrqEnable, 32'd3);
    write_reg(SgRegCtrl, 32'h1);
    for (int unsigned index = 0; index < SgNumCounters; index++) begin
      addr = SgRegCounterBase + 12'(4 * index);
      run_counting_batch();
      write_reg(SgRegIrqStatus, 32'h1);
      read_reg(addr, data);
      $display("test clear_then_read: counter 0x%03h reads %0d before the clear", addr, data);
      if (data == 0) fail($sformatf("counter 0x%03h did not count before the clear", addr));
      expect_after_write(SgRegCtrl, 32'h9, addr, 32'd0);
    end
    end_test();
  endtask

  // Every other write that a read can see is seen by the transfer right
  // after it
  task automatic test_read_after_write();
    logic [31:0] head;
    logic [11:0] error_regs[$] = '{SgRegStatus, SgRegErrCode, SgRegErrAddrLo, SgRegErrAddrHi,
                                   SgRegErrIndex};
    begin_test("read_after_write");

    // Field values, with the ring idle
    write_reg(SgRegCtrl, 32'd0);
    expect_after_write(SgRegCtrl, 32'h1, SgRegCtrl, 32'h1);
    expect_after_write(SgRegCtrl, 32'hE, SgRegCtrl, 32'h0);
    expect_after_write(SgRegIrqEnable, 32'h2, SgRegIrqEnable, 32'h2);
    expect_after_write(SgRegIrqEnable, 32'h1, SgRegIrqEnable, 32'h1);
    expect_after_write(SgRegRingBaseLo, 32'hABCD_EF80, SgRegRingBaseLo, 32'hABCD_EF80);
    expect_after_write(SgRegRingBaseHi, 32'h0000_005A, SgRegRingBaseHi, 32'h0000_005A);
    expect_after_write(SgRegRingSize, 32'h0000_0007, SgRegRingSize, 32'h0000_0007);
    expect_after_write(SgRegArbShare, 32'h0001_0203, SgRegArbShare, 32'h0001_0203);
    expect_after_write(SgRegRdQuota, 32'h0000_2A15, SgRegRdQuota, 32'h0000_2A15);
    read_reg(SgRegRingHead, head);
    expect_after_write(SgRegRingTail, head + 1, SgRegRingTail, head + 1);
    expect_after_write(SgRegRingTail, head, SgRegStatus, 32'h4, 32'h4);
    expect_after_write(SgRegRingTail, head + 1, SgRegStatus, 32'h0, 32'h4);
    write_reg(SgRegRingTail, head);
    write_reg(SgRegRingBaseLo, 32'(RingBase));
    write_reg(SgRegRingBaseHi, 32'(RingBase >> 32));
    write_reg(SgRegRingSize, 32'd4);
    write_reg(SgRegArbShare, 32'(SgArbShareReset));
    write_reg(SgRegRdQuota, {17'd0, SgQuotaFetchReset, 1'b0, SgQuotaWalkReset});
    write_reg(SgRegIrqEnable, 32'd3);
    write_reg(SgRegCtrl, 32'h1);

    // IRQ_STATUS.DONE cleared by writing one
    run_counting_batch();
    expect_after_write(SgRegIrqStatus, 32'h1, SgRegIrqStatus, 32'h0);

    // IRQ_STATUS.ERROR, and STATUS.ERROR and each error register by CLEAR_ERROR
    foreach (error_regs[index]) begin
      run_aborted_batch();
      if (index == 0) expect_after_write(SgRegIrqStatus, 32'h2, SgRegIrqStatus, 32'h0);
      else write_reg(SgRegIrqStatus, 32'h2);
      expect_after_write(SgRegCtrl, 32'h5, error_regs[index], 32'h0,
                         (error_regs[index] == SgRegStatus) ? 32'h2 : 32'hFFFF_FFFF);
    end
    end_test();
  endtask

  initial begin
    tests_run = 0;
    tests_failed = 0;
    test = "reset";
    reset_dut();
    test_reset_values();
    test_unlisted_offsets();
    test_register_fields();
    test_ring_idle();
    test_invalid_descriptors();
    test_batch_complete();
    test_data_error();
    test_fetch_error();
    test_status_error();
    test_abort_order();
    test_span_counters();
    test_clear_then_read();
    test_read_after_write();
    if (tests_failed == 0) begin
      $display("PASS gna_subgraph_cmd_tb: %0d tests, %0d cycles", tests_run, cycle);
    end else begin
      $display("FAIL gna_subgraph_cmd_tb: %0d of %0d tests failed", tests_failed, tests_run);
      $error("gna_subgraph_cmd_tb failed");
    end
    $finish;
  end

endmodule
