// Output-stationary systolic array

module gna_comb_array
  import gna_pkg::*;
#(
    parameter int unsigned Dim = ArrayDim
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [Dim-1:0]       row_flush_i,
    input  logic                 bus_flush_i,
    // Hold, one copy for each row and one for each column bus, a cycle ahead
    input  logic [Dim-1:0]       row_hold_i,
    input  logic [Dim-1:0]       col_hold_i,
    // Rows, already skewed
    input  logic [Dim-1:0]       row_valid_i,
    input  logic [Dim-1:0]       row_first_i,
    input  logic [Dim-1:0]       row_last_i,
    input  logic [Dim-1:0][ 7:0] row_feature_i,
    // Columns, already skewed
    input  logic [Dim-1:0][ 7:0] col_weight_i,
    // Column result buses, registered, with the valid dropped while held
    output logic [Dim-1:0]       col_valid_o,
    output logic [Dim-1:0]       col_first_o,
    output logic [Dim-1:0][31:0] col_sum_o,
    output logic                 array_en_o,
    output logic                 mac_o
);

  logic [Dim-1:0][  Dim:0]       valid_h;
  logic [Dim-1:0][  Dim:0]       first_h;
  logic [Dim-1:0][  Dim:0]       last_h;
  logic [Dim-1:0][  Dim:0][ 7:0] feature_h;
  // Weights leaving the bottom row are not used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  Dim:0][Dim-1:0][ 7:0] weight_v;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Dim-1:0][Dim-1:0]       done;
  logic [Dim-1:0][Dim-1:0]       done_high;
  logic [Dim-1:0][Dim-1:0]       held;
  logic [Dim-1:0][Dim-1:0]       enabled;
  logic [Dim-1:0]                bus_hold_q;
  logic [Dim-1:0]                col_valid_q;
  logic [Dim-1:0][Dim-1:0][15:0] sum_low;
  logic [Dim-1:0][Dim-1:0][15:0] sum_high;

  for (genvar r = 0; r < Dim; r++) begin : g_row
    assign valid_h[r][0]   = row_valid_i[r];
    assign first_h[r][0]   = row_first_i[r];
    assign last_h[r][0]    = row_last_i[r];
    assign feature_h[r][0] = row_feature_i[r];

    for (genvar c = 0; c < Dim; c++) begin : g_col
      gna_comb_pe u_pe (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .flush_i    (row_flush_i[r]),
          .hold_i     (row_hold_i[r]),
          .valid_i    (valid_h[r][c]),
          .first_i    (first_h[r][c]),
          .last_i     (last_h[r][c]),
          .feature_i  (feature_h[r][c]),
          .weight_i   (weight_v[r][c]),
          .valid_o    (valid_h[r][c+1]),
          .first_o    (first_h[r][c+1]),
          .last_o     (last_h[r][c+1]),
          .feature_o  (feature_h[r][c+1]),
          .weight_o   (weight_v[r+1][c]),
          .done_o     (done[r][c]),
          .done_high_o(done_high[r][c]),
          .sum_low_o  (sum_low[r][c]),
          .sum_high_o (sum_high[r][c]),
          .held_o     (held[r][c]),
          .enabled_o  (enabled[r][c])
      );
    end
  end

  assign weight_v[0] = col_weight_i;

  // Drive the column buses, on which exactly one element of a column completes per cycle.
  // The high half of a sum settles one cycle after the low half. The bus registers hold
  // with the elements, so the lanes take each result once, in the first cycle after the
  // hold.
  for (genvar c = 0; c < Dim; c++) begin : g_bus
    logic        bus_valid;
    logic [15:0] bus_low;
    logic [15:0] bus_high;
    logic        low_valid_q;
    logic        low_first_q;
    logic [15:0] low_q;

    always_comb begin
      bus_valid = 1'b0;
      bus_low   = '0;
      bus_high  = '0;
      for (int r = 0; r < Dim; r++) begin
        bus_valid = bus_valid | done[r][c];
        bus_low   = bus_low | (sum_low[r][c] & {16{done[r][c]}});
        bus_high  = bus_high | (sum_high[r][c] & {16{done_high[r][c]}});
      end
    end

    (* keep *)
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        bus_hold_q[c] <= 1'b0;
      end else begin
        bus_hold_q[c] <= col_hold_i[c];
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni || bus_flush_i) begin
        low_valid_q    <= 1'b0;
        low_first_q    <= 1'b0;
        col_valid_q[c] <= 1'b0;
        col_first_o[c] <= 1'b0;
      end else if (!bus_hold_q[c]) begin
        low_valid_q    <= bus_valid;
        low_first_q    <= done[0][c];
        col_valid_q[c] <= low_valid_q;
        col_first_o[c] <= low_first_q;
      end
    end

    always_ff @(posedge clk_i) begin
      if (bus_valid && !bus_hold_q[c]) begin
        low_q <= bus_low;
      end
    end

    always_ff @(posedge clk_i) begin
      if (low_valid_q && !bus_hold_q[c]) begin
        col_sum_o[c] <= {bus_high, low_q};
      end
    end

    assign col_valid_o[c] = col_valid_q[c] && !bus_hold_q[c];
  end

  // Report activity to the performance counters, both a cycle late. A held element is
  // not enabled, and element (0, 0) takes no operands while held. An element is enabled
  // by its registered operands or, in column 0, by the row's operands arriving.
  logic [Dim-1:0] row_taken;

  for (genvar r = 0; r < Dim; r++) begin : g_row_taken
    assign row_taken[r] = row_valid_i[r] && !held[r][0];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      array_en_o <= 1'b0;
      mac_o      <= 1'b0;
    end else begin
      array_en_o <= |enabled || |row_taken;
      mac_o      <= row_taken[0];
    end
  end

endmodule
