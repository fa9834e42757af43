// Single-port macro model

module gna_gl_sram #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk,
    input  logic                 ce_in,
    input  logic                 we_in,
    input  logic [AddrWidth-1:0] addr_in,
    input  logic [    Width-1:0] wd_in,
    output logic [    Width-1:0] rd_out
);

  logic [Width-1:0] mem           [Depth];
  logic             read;
  logic             write_maybe;
  logic             control_known;

  assign read = ce_in === 1'b1 && we_in === 1'b0;
  assign write_maybe = ce_in !== 1'b0 && we_in !== 1'b0;
  assign control_known = !$isunknown({ce_in, we_in});

  // Write, spoiling every word an unknown address or enable could reach
  always @(posedge clk) begin
    if (write_maybe) begin
      if ($isunknown(addr_in)) begin
        for (int unsigned i = 0; i < Depth; i++) begin
          mem[i] <= 'x;
        end
      end else if (control_known) begin
        mem[addr_in] <= wd_in;
      end else begin
        mem[addr_in] <= 'x;
      end
    end
  end

  // Register read data. The output is undefined after any edge without a read,
  // so it turns X then and the wrapper must not use it.
  always @(posedge clk) begin
    if (read && !$isunknown(addr_in)) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
