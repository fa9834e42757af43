// APB4 host

module gna_tb_apb_host
  import gna_pkg::ApbAddrWidth;
  import gna_pkg::ApbDataWidth;
  import gna_tb_pkg::*;
#(
    parameter logic [ApbAddrWidth-1:0] LastCounter = 12'h13C
) (
    input  logic                    clk_i,
    output logic                    psel_o,
    output logic                    penable_o,
    output logic                    pwrite_o,
    output logic [ApbAddrWidth-1:0] paddr_o,
    output logic [ApbDataWidth-1:0] pwdata_o,
    output logic [             3:0] pstrb_o,
    output logic [             2:0] pprot_o,
    input  logic                    pready_i,
    input  logic [ApbDataWidth-1:0] prdata_i,
    input  logic                    pslverr_i
);

  // Access phases allowed before the host gives up
  localparam int unsigned ReadyLimit = 16;

  // Phase that the tasks ask for
  bit select;
  bit enable;
  bit write_phase;
  logic [ApbAddrWidth-1:0] address;
  logic [ApbDataWidth-1:0] write_data;

  initial begin
    select = 1'b0;
    enable = 1'b0;
    write_phase = 1'b0;
    address = '0;
    write_data = '0;
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
  end

  // Drive the bus from one process at each falling edge, so that a transfer that starts at
  // the rising edge where another ends takes the bus. Assignments of both at that rising edge
  // would not keep their order in Verilator when they come from the same task.
  always @(negedge clk_i) begin
    psel_o <= select;
    penable_o <= enable;
    pwrite_o <= write_phase;
    paddr_o <= address;
    pwdata_o <= write_data;
    pstrb_o <= write_phase ? 4'hF : 4'h0;
    pprot_o <= 3'b000;
  end

  // Register offsets of the block
  function automatic bit listed(logic [ApbAddrWidth-1:0] offset);
    if (offset[1:0] != 2'b00) return 1'b0;
    if (offset <= 12'h034 || offset == 12'h040 || offset == 12'h044) return 1'b1;
    return offset >= 12'h100 && offset <= LastCounter;
  endfunction

  // Run one transfer and check its completion. With at_edge set the caller has just
  // woken on a clock edge, and the setup phase starts in the cycle that follows it.
  task automatic transfer(input bit write, input logic [ApbAddrWidth-1:0] offset,
                          input logic [ApbDataWidth-1:0] wdata,
                          output logic [ApbDataWidth-1:0] rdata, input bit at_edge = 1'b0);
    int unsigned waits;
    string kind;
    kind = write ? "write" : "read";

    // Ask for the setup phase
    if (!at_edge) @(posedge clk_i);
    select = 1'b1;
    enable = 1'b0;
    write_phase = write;
    address = offset;
    write_data = write ? wdata : '0;

    // Hold the access phase until pready
    @(posedge clk_i);
    enable = 1'b1;
    waits = 0;
    do begin
      @(posedge clk_i);
      waits++;
    end while (pready_i !== 1'b1 && waits < ReadyLimit);
    rdata = prdata_i;

    if (pready_i !== 1'b1) tb_error($sformatf("APB %s 0x%03h got no pready", kind, offset));
    else if (pslverr_i !== !listed(offset))
      tb_error($sformatf("APB %s 0x%03h pslverr %b", kind, offset, pslverr_i));
    else if (!write && !listed(offset) && rdata !== '0)
      tb_error($sformatf("APB read 0x%03h of an unlisted offset returned 0x%08h", offset, rdata));

    select = 1'b0;
    enable = 1'b0;
  endtask

  task automatic write(input logic [ApbAddrWidth-1:0] offset, input logic [ApbDataWidth-1:0] data);
    logic [ApbDataWidth-1:0] unused_rdata;
    transfer(1'b1, offset, data, unused_rdata);
  endtask

  // Write with the setup phase in the cycle after the edge the caller woke on, so that the
  // access phase comes two cycles after the cycle that edge ends
  task automatic write_at_edge(input logic [ApbAddrWidth-1:0] offset,
                               input logic [ApbDataWidth-1:0] data);
    logic [ApbDataWidth-1:0] unused_rdata;
    transfer(1'b1, offset, data, unused_rdata, 1'b1);
  endtask

  task automatic read(input logic [ApbAddrWidth-1:0] offset, output logic [ApbDataWidth-1:0] data);
    transfer(1'b0, offset, '0, data);
  endtask

  // Read with the setup phase in the cycle after the edge the caller woke on. Called right
  // after another transfer returns, it follows that transfer with no idle cycle.
  task automatic read_at_edge(input logic [ApbAddrWidth-1:0] offset,
                              output logic [ApbDataWidth-1:0] data);
    transfer(1'b0, offset, '0, data, 1'b1);
  endtask

endmodule
