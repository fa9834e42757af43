// Error register watch

module gna_tb_error_watch
  import gna_pkg::ApbAddrWidth;
  import gna_pkg::ApbDataWidth;
  import gna_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                    psel_i,
    input logic                    penable_i,
    input logic                    pwrite_i,
    input logic [ApbAddrWidth-1:0] paddr_i,
    input logic                    pready_i,
    input logic [ApbDataWidth-1:0] prdata_i,

    input logic arvalid_i,
    input logic arready_i,
    input logic rlast_i,
    input logic rvalid_i,
    input logic rready_i,
    input logic awvalid_i,
    input logic awready_i,
    input logic wlast_i,
    input logic wvalid_i,
    input logic wready_i,
    input logic bvalid_i,
    input logic bready_i,

    output longint          reads_open_o,
    output longint          writes_open_o,
    output longint          setup_reads_open_o,
    output longint          setup_writes_open_o,
    output int unsigned     watched_reads_o,
    output int unsigned     shown_reads_o,
    output int unsigned     open_reads_o
);

  localparam logic [ApbAddrWidth-1:0] StatusOffset = 12'h008;
  localparam logic [ApbAddrWidth-1:0] ErrCodeOffset = 12'h028;
  localparam logic [ApbAddrWidth-1:0] ErrAddrLowOffset = 12'h02C;
  localparam logic [ApbAddrWidth-1:0] ErrAddrHighOffset = 12'h030;
  localparam logic [ApbAddrWidth-1:0] ErrIndexOffset = 12'h034;
  localparam int unsigned BusyBit = 0;
  localparam int unsigned ErrorBit = 1;

  longint unsigned cycle;

  initial cycle = 0;

  always @(posedge clk_i) cycle <= cycle + 1;

  // AXI handshakes
  logic read_start;
  logic read_end;
  logic write_address;
  logic write_first;
  logic write_end;
  logic write_inside;

  assign read_start = arvalid_i === 1'b1 && arready_i === 1'b1;
  assign read_end = rvalid_i === 1'b1 && rready_i === 1'b1 && rlast_i === 1'b1;
  assign write_address = awvalid_i === 1'b1 && awready_i === 1'b1;
  assign write_first = wvalid_i === 1'b1 && wready_i === 1'b1 && !write_inside;
  assign write_end = bvalid_i === 1'b1 && bready_i === 1'b1;

  // Bursts open in a cycle are those still open once that cycle's handshakes have been taken.
  // A read burst is open from the cycle of its address handshake up to the cycle before its
  // last beat, and a write burst from the cycle of its address or first data handshake,
  // whichever comes first, up to the cycle before its response. A burst whose last handshake
  // falls in a read's setup cycle is complete from the access cycle on, so the block may
  // already show the error in that read.
  longint read_starts;
  longint read_ends;
  longint write_addresses;
  longint write_firsts;
  longint write_ends;
  longint write_starts;

  initial begin
    read_starts = 0;
    read_ends = 0;
    write_addresses = 0;
    write_firsts = 0;
    write_ends = 0;
    write_inside = 1'b0;
  end

  assign write_starts = (write_addresses + longint'(write_address) >
                         write_firsts + longint'(write_first)) ?
      write_addresses + longint'(write_address) : write_firsts + longint'(write_first);
  assign reads_open_o = read_starts + longint'(read_start) - read_ends - longint'(read_end);
  assign writes_open_o = write_starts - write_ends - longint'(write_end);

  // Count the bursts, all abandoned in reset
  always @(posedge clk_i) begin
    if (rst_ni !== 1'b1) begin
      read_starts <= 0;
      read_ends <= 0;
      write_addresses <= 0;
      write_firsts <= 0;
      write_ends <= 0;
      write_inside <= 1'b0;
    end else begin
      read_starts <= read_starts + longint'(read_start);
      read_ends <= read_ends + longint'(read_end);
      write_addresses <= write_addresses + longint'(write_address);
      write_firsts <= write_firsts + longint'(write_first);
      write_ends <= write_ends + longint'(write_end);
      if (wvalid_i === 1'b1 && wready_i === 1'b1) write_inside <= wlast_i !== 1'b1;
    end
  end

  function automatic string register_name(logic [ApbAddrWidth-1:0] offset);
    case (offset)
      StatusOffset: return "STATUS";
      ErrCodeOffset: return "ERR_CODE";
      ErrAddrLowOffset: return "ERR_ADDR_LO";
      ErrAddrHighOffset: return "ERR_ADDR_HI";
      ErrIndexOffset: return "ERR_INDEX";
      default: return $sformatf("0x%03h", offset);
    endcase
  endfunction

  function automatic bit watched(logic [ApbAddrWidth-1:0] offset);
    return offset == StatusOffset || offset == ErrCodeOffset || offset == ErrAddrLowOffset ||
        offset == ErrAddrHighOffset || offset == ErrIndexOffset;
  endfunction

  // Fail a read of STATUS or an error register that shows an error while a burst is open in
  // its setup or access cycle, and a STATUS read with BUSY and ERROR both set. The block shows
  // an error only once the failed job or batch has drained, and a halted ring is not busy.
  logic setup;
  logic completion;
  logic shown;
  logic burst_open;
  longint unsigned setup_cycle;
  int unsigned watched_reads;
  int unsigned shown_reads;
  int unsigned open_reads;

  initial begin
    setup_reads_open_o = 0;
    setup_writes_open_o = 0;
    setup_cycle = 0;
    watched_reads = 0;
    shown_reads = 0;
    open_reads = 0;
  end

  assign setup = rst_ni === 1'b1 && psel_i === 1'b1 && penable_i !== 1'b1;
  assign completion = rst_ni === 1'b1 && psel_i === 1'b1 && penable_i === 1'b1 &&
      pready_i === 1'b1 && pwrite_i !== 1'b1 && watched(paddr_i);
  assign shown = paddr_i == StatusOffset ? prdata_i[ErrorBit] !== 1'b0 : prdata_i !== '0;
  assign burst_open = setup_reads_open_o != 0 || setup_writes_open_o != 0 || reads_open_o != 0 ||
      writes_open_o != 0;

  // Count a read from its access cycle on, so that a total taken at the edge that ends the
  // access cycle includes it
  assign watched_reads_o = watched_reads + int'(completion);
  assign shown_reads_o = shown_reads + int'(completion && shown);
  assign open_reads_o = open_reads + int'(completion && burst_open);

  always @(posedge clk_i) begin
    if (setup) begin
      setup_reads_open_o <= reads_open_o;
      setup_writes_open_o <= writes_open_o;
      setup_cycle <= cycle;
    end
    if (completion) begin
      watched_reads <= watched_reads + 1;
      if (shown) shown_reads <= shown_reads + 1;
      if (burst_open) open_reads <= open_reads + 1;
      if (shown && burst_open)
        tb_error($sformatf({"%s reads 0x%08h at cycle %0d with %0d read and %0d write bursts ",
                            "open, %0d and %0d in its setup phase at cycle %0d"},
                           register_name(paddr_i), prdata_i, cycle, reads_open_o,
                           writes_open_o, setup_reads_open_o, setup_writes_open_o,
                           setup_cycle));
      if (paddr_i == StatusOffset && prdata_i[BusyBit] === 1'b1 && prdata_i[ErrorBit] !== 1'b0)
        tb_error($sformatf("STATUS reads 0x%08h at cycle %0d with BUSY and ERROR both set",
                           prdata_i, cycle));
    end
  end

endmodule
