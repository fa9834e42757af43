// Skew buffers feeding the array rows and columns

module gna_comb_skew
  import gna_pkg::*;
#(
    parameter int unsigned Dim = ArrayDim,
    localparam int unsigned RowWidth = $clog2(Dim),
    localparam int unsigned CountWidth = $clog2(Dim + 1)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        flush_i,
    // Hold of each row, a cycle ahead of the row's copy
    input  logic  [       Dim-1:0]      hold_i,
    // Feed step of row 0, features k of the group
    input  logic                        feed_valid_i,
    input  logic                        feed_first_i,
    input  logic                        feed_last_i,
    input  logic  [           5:0]      feed_byte_i,
    input  logic  [CountWidth-1:0]      feed_count_i,
    // Weight word of the same step, one cycle later
    input  logic  [       Dim-1:0][7:0] weight_i,
    // Block prefetch from the ABC
    input  logic                        reserve_i,
    input  logic  [  RowWidth-1:0]      reserve_row_i,
    input  logic                        fill_i,
    input  logic  [  RowWidth-1:0]      fill_row_i,
    input  beat_t                       fill_data_i,
    output logic  [       Dim-1:0]      busy_o,
    output logic                        row0_ready_o,
    output logic                        underrun_o,
    // Array inputs
    output logic  [       Dim-1:0]      row_valid_o,
    output logic  [       Dim-1:0]      row_first_o,
    output logic  [       Dim-1:0]      row_last_o,
    output logic  [       Dim-1:0][7:0] row_feature_o,
    output logic  [       Dim-1:0][7:0] col_weight_o
);

  localparam int unsigned Banks = 2;
  localparam int unsigned BankDepth = Dim / Banks;
  localparam int unsigned BankAddrWidth = $clog2(BankDepth);

  typedef struct packed {
    logic                  valid;
    logic                  first;
    logic                  last;
    logic [5:0]            byte_index;
    logic [CountWidth-1:0] count;
  } step_t;

  // Tell whether a row takes its next block at a step
  function automatic logic starts_block(logic valid, logic [5:0] byte_index,
                                        logic [CountWidth-1:0] count, logic [CountWidth-1:0] row);
    return valid && (byte_index == '0) && (row < count);
  endfunction

  step_t             feed_step;
  step_t [  Dim-1:0] step_q;
  logic  [  Dim-1:0] hold_q;
  logic              bank_hold_q;
  logic              advance;
  logic  [  Dim-1:0] shift;
  logic  [  Dim-1:0] take_held;
  logic  [  Dim-1:0] busy_q;
  logic  [  Dim-1:0] ready_q;
  logic  [  Dim-1:0] take;
  logic  [  Dim-1:0] active;
  logic  [  Dim-1:0] take_next;
  logic  [  Dim-1:0] take_after;
  logic  [  Dim-1:0] late;
  logic  [  Dim-1:0] early;
  logic  [  Dim-1:0] early_q;
  logic  [  Dim-1:0] staged_q;
  logic              underrun_q;
  logic  [Banks-1:0] clash;
  beat_t             row0_next_q;
  beat_t [Banks-1:0] bank_rdata;
  beat_t [Banks-1:0] stage_q;
  beat_t [  Dim-1:0] next_block;
  beat_t [  Dim-1:0] block_q;

  assign feed_step = '{
          valid: feed_valid_i,
          first: feed_first_i,
          last: feed_last_i,
          byte_index: feed_byte_i,
          count: feed_count_i
      };

  // Copy the hold for each row and once for the banks
  (* keep *)
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_q      <= '0;
      bank_hold_q <= 1'b0;
    end else begin
      hold_q      <= hold_i;
      bank_hold_q <= hold_i[0];
    end
  end

  assign advance = !bank_hold_q;

  // Delay the row control by one cycle per row
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      step_q <= '0;
    end else begin
      if (!hold_q[0]) begin
        step_q[0] <= feed_step;
      end
      for (int r = 1; r < Dim; r++) begin
        if (!hold_q[r]) begin
          step_q[r] <= step_q[r-1];
        end
      end
    end
  end

  for (genvar r = 0; r < Dim; r++) begin : g_row
    assign active[r] = step_q[r].valid && (CountWidth'(r) < step_q[r].count);
    assign take[r] = starts_block(
        step_q[r].valid, step_q[r].byte_index, step_q[r].count, CountWidth'(r)
    );
    assign take_held[r] = take[r] && !hold_q[r];
    assign shift[r] = step_q[r].valid && !hold_q[r];

    // Track the prefetched block
    always_ff @(posedge clk_i) begin
      if (!rst_ni || flush_i) begin
        busy_q[r]  <= 1'b0;
        ready_q[r] <= 1'b0;
      end else begin
        if (reserve_i && (reserve_row_i == RowWidth'(r))) begin
          busy_q[r] <= 1'b1;
        end else if (take_held[r]) begin
          busy_q[r] <= 1'b0;
        end
        if (fill_i && (fill_row_i == RowWidth'(r))) begin
          ready_q[r] <= 1'b1;
        end else if (take_held[r]) begin
          ready_q[r] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (take_held[r]) begin
        block_q[r] <= next_block[r];
      end
    end

    // Select the feature byte for the array
    always_ff @(posedge clk_i) begin
      if (!rst_ni || flush_i) begin
        row_valid_o[r] <= 1'b0;
        row_first_o[r] <= 1'b0;
        row_last_o[r]  <= 1'b0;
      end else if (!hold_q[r]) begin
        row_valid_o[r] <= active[r];
        row_first_o[r] <= active[r] && step_q[r].first;
        row_last_o[r]  <= active[r] && step_q[r].last;
      end
    end

    always_ff @(posedge clk_i) begin
      if (active[r] && !hold_q[r]) begin
        row_feature_o[r] <= take[r] ? next_block[r][7:0] : block_q[r][8*step_q[r].byte_index+:8];
      end
    end
  end

  // Delay the weight bytes by one cycle per column
  for (genvar c = 0; c < Dim; c++) begin : g_col
    logic [c:0][7:0] weight_q;

    always_ff @(posedge clk_i) begin
      if (shift[0]) begin
        weight_q[0] <= weight_i[c];
      end
      for (int i = 1; i <= c; i++) begin
        if (shift[i]) begin
          weight_q[i] <= weight_q[i-1];
        end
      end
    end

    assign col_weight_o[c] = weight_q[c];
  end

  // Predict the takes of the next cycle and of the one after
  for (genvar r = 0; r < Dim; r++) begin : g_predict
    if (r == 0) begin : g_first
      assign take_next[r] = starts_block(
          feed_step.valid, feed_step.byte_index, feed_step.count, CountWidth'(r)
      );
      assign take_after[r] = 1'b0;
    end else if (r == 1) begin : g_second
      assign take_next[r] = starts_block(
          step_q[r-1].valid, step_q[r-1].byte_index, step_q[r-1].count, CountWidth'(r)
      );
      assign take_after[r] = starts_block(
          feed_step.valid, feed_step.byte_index, feed_step.count, CountWidth'(r)
      );
    end else begin : g_rest
      assign take_next[r] = starts_block(
          step_q[r-1].valid, step_q[r-1].byte_index, step_q[r-1].count, CountWidth'(r)
      );
      assign take_after[r] = starts_block(
          step_q[r-2].valid, step_q[r-2].byte_index, step_q[r-2].count, CountWidth'(r)
      );
    end
  end

  // Keep row 0's next block in a register. Its take is known only a cycle ahead, too late
  // to move its read away from a row of the same bank taking in the same cycle.
  always_ff @(posedge clk_i) begin
    if (fill_i && (fill_row_i == '0)) begin
      row0_next_q <= fill_data_i;
    end
  end

  // Rows take their next block from a RAM read in the cycle before. Two rows of one bank
  // take in the same cycle only where the first block of a group follows closely on the
  // last block of the group before. Both sweeps move one row per cycle, so that bank
  // serves no row in the cycle before, and the higher row is read a cycle earlier.
  // While the array is held, no row is read, and each bank keeps its last read word
  // until the take that follows the hold.
  assign late = take_next & ~early_q & ~Dim'(1) & {Dim{advance}};

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic [    BankDepth-1:0] late_rows;
    logic [    BankDepth-1:0] after_rows;
    logic [    BankDepth-1:0] loaded_rows;
    logic [BankAddrWidth-1:0] late_addr;
    logic [BankAddrWidth-1:0] early_addr;
    logic [BankAddrWidth-1:0] read_addr;
    logic [BankAddrWidth-1:0] write_addr;
    logic                     read;
    logic                     write;

    for (genvar i = 0; i < BankDepth; i++) begin : g_word
      localparam int unsigned Row = Banks * i + b;

      assign late_rows[i] = late[Row];
      assign after_rows[i] = take_after[Row];
      assign loaded_rows[i] = early_q[Row];
      assign early[Row]     = clash[b] && (late_rows == '0) && (early_addr == BankAddrWidth'(i))
          && advance;

      if (Row == 0) begin : g_register
        assign next_block[Row] = row0_next_q;
      end else begin : g_ram
        assign next_block[Row] = staged_q[Row] ? stage_q[b] : bank_rdata[b];
      end
    end

    // Find the row read late and the higher of two rows taking together
    always_comb begin
      late_addr  = '0;
      early_addr = '0;
      for (int i = BankDepth - 1; i >= 0; i--) begin
        if (late_rows[i]) begin
          late_addr = BankAddrWidth'(i);
        end
      end
      for (int i = 0; i < BankDepth; i++) begin
        if (after_rows[i]) begin
          early_addr = BankAddrWidth'(i);
        end
      end
    end

    assign clash[b]   = (after_rows & (after_rows - 1'b1)) != '0;
    assign read       = ((late_rows != '0) || clash[b]) && advance;
    assign read_addr  = (late_rows != '0) ? late_addr : early_addr;
    assign write      = fill_i && (fill_row_i != '0) && (fill_row_i[0] == 1'(b));
    assign write_addr = fill_row_i[RowWidth-1:1];

    gna_ram_1r1w #(
        .Depth   (BankDepth),
        .Width   (BeatWidth),
        .HoldRead(1'b1)
    ) u_next (
        .clk_i  (clk_i),
        .we_i   (write),
        .waddr_i(write_addr),
        .wdata_i(fill_data_i),
        .re_i   (read),
        .raddr_i(read_addr),
        .rdata_o(bank_rdata[b])
    );

    // Hold an early read until its take
    always_ff @(posedge clk_i) begin
      if ((loaded_rows != '0) && advance) begin
        stage_q[b] <= bank_rdata[b];
      end
    end
  end

  // Track the rows read early
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      early_q  <= '0;
      staged_q <= '0;
    end else if (advance) begin
      early_q  <= early;
      staged_q <= early_q;
    end
  end

  // Flag a row whose block is read from its bank or taken before it is filled. A fill in the
  // cycle of the read is not yet in the read data, so readiness is checked at the read.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      underrun_q <= 1'b0;
    end else begin
      underrun_q <= |((late | early | take_held) & ~ready_q);
    end
  end

  assign busy_o       = busy_q;
  assign row0_ready_o = ready_q[0];
  assign underrun_o   = underrun_q;

endmodule
