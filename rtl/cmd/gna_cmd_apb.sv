// Command register access

module gna_cmd_apb
  import gna_pkg::*;
#(
    parameter logic [ApbAddrWidth-1:0] CtrlOffset = 12'h004
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic [ApbDataWidth-1:0] pwdata_i,
    output logic                    pready_o,
    output logic [ApbDataWidth-1:0] prdata_o,
    output logic                    pslverr_o,
    // Register file view
    input  logic                    busy_i,
    input  logic [ApbDataWidth-1:0] read_data_i,
    input  logic                    read_mapped_i,
    output logic                    access_o,
    output logic                    write_o,
    // CTRL fields
    output logic                    enable_o,
    output logic                    abort_o,
    output logic                    clear_error_o,
    output logic                    clear_counters_o
);

  logic access;
  logic write;
  logic write_ctrl;
  logic enable_q;

  // Decode the access phase
  assign access = psel_i && penable_i && rst_ni;
  assign write = access && pwrite_i;
  assign write_ctrl = write && (paddr_i == CtrlOffset);

  // Take the CTRL strobes; an error is cleared only between batches
  assign abort_o = write_ctrl && pwdata_i[1];
  assign clear_error_o = write_ctrl && pwdata_i[2] && !busy_i;
  assign clear_counters_o = write_ctrl && pwdata_i[3];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else if (write_ctrl) begin
      enable_q <= pwdata_i[0];
    end
  end

  assign enable_o = enable_q;
  assign access_o = access;
  assign write_o  = write;

  // Complete every access in its first cycle. The read data and the error are
  // taken in the cycle before, the setup phase or a cycle of an access that
  // the reset holds, so that no path runs from an APB input to an output.
  logic                    completing;
  logic                    take;
  logic [ApbDataWidth-1:0] rdata_q;
  logic                    slverr_q;

  assign completing = penable_i && rst_ni;
  assign take = psel_i && !completing;

  always_ff @(posedge clk_i) begin
    rdata_q  <= (take && !pwrite_i) ? read_data_i : '0;
    slverr_q <= take && !read_mapped_i;
  end

  assign pready_o  = rst_ni;
  assign prdata_o  = rdata_q;
  assign pslverr_o = slverr_q;

  logic unused_wdata;
  assign unused_wdata = ^pwdata_i[ApbDataWidth-1:4];

endmodule
