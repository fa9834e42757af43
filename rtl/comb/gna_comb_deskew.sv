// Byte deskew of the column outputs

module gna_comb_deskew
  import gna_pkg::*;
#(
    parameter int unsigned Dim = ArrayDim
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                flush_i,
    // Hold of the array delayed by the lanes, a cycle ahead of the copies here
    input  logic                hold_i,
    // The last column needs no delay, so its valid is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [Dim-1:0]      valid_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                first_i,
    input  logic [Dim-1:0][7:0] data_i,
    output logic                valid_o,
    output logic                first_o,
    output logic [Dim-1:0][7:0] data_o
);

  // Delay column c by Dim - 1 - c cycles. The lanes pass on the gaps of a hold, and the
  // delays hold over them, so the columns of a vertex stay together.
  logic [Dim-2:0] hold_q;
  logic           flag_hold_q;

  (* keep *)
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_q      <= '0;
      flag_hold_q <= 1'b0;
    end else begin
      hold_q      <= {(Dim - 1) {hold_i}};
      flag_hold_q <= hold_i;
    end
  end

  for (genvar c = 0; c < Dim; c++) begin : g_col
    localparam int unsigned Depth = Dim - 1 - c;

    if (Depth == 0) begin : g_direct
      assign data_o[c] = data_i[c];
    end else begin : g_delay
      logic [Depth-1:0]      col_valid_q;
      logic [Depth-1:0][7:0] data_q;

      always_ff @(posedge clk_i) begin
        if (!rst_ni || flush_i) begin
          col_valid_q <= '0;
        end else if (!hold_q[c]) begin
          col_valid_q[0] <= valid_i[c];
          for (int i = 1; i < Depth; i++) begin
            col_valid_q[i] <= col_valid_q[i-1];
          end
        end
      end

      always_ff @(posedge clk_i) begin
        if (valid_i[c] && !hold_q[c]) begin
          data_q[0] <= data_i[c];
        end
        for (int i = 1; i < Depth; i++) begin
          if (col_valid_q[i-1] && !hold_q[c]) begin
            data_q[i] <= data_q[i-1];
          end
        end
      end

      assign data_o[c] = data_q[Depth-1];
    end
  end

  // Take the vertex flags from column 0
  logic [Dim-2:0] valid_q;
  logic [Dim-2:0] first_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      valid_q <= '0;
      first_q <= '0;
    end else if (!flag_hold_q) begin
      valid_q <= {valid_q[Dim-3:0], valid_i[0]};
      first_q <= {first_q[Dim-3:0], valid_i[0] && first_i};
    end
  end

  assign valid_o = valid_q[Dim-2] && !flag_hold_q;
  assign first_o = first_q[Dim-2];

endmodule
