// Subgraph table stash

module gna_subgraph_stash
  import gna_subgraph_pkg::*;
#(
    parameter int unsigned Entries = StashEntries
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     clear_i,
    // Search and fill of the compare stage
    input  global_id_t               search_key_i,
    output logic                     hit_o,
    output local_id_t                hit_local_id_o,
    output logic                     full_o,
    output logic       [Entries-1:0] next_slot_o,
    input  logic                     reserve_i,
    // Entry write of the output stage
    input  logic                     write_i,
    input  logic       [Entries-1:0] write_slot_i,
    input  global_id_t               write_key_i,
    input  local_id_t                write_local_id_i
);

  // Slots are reserved in order when the compare stage decides an insert, so
  // the reserved slots are always 0 to k - 1 and the next one is the first
  // clear bit. The entry is written one cycle later, and its valid bit only
  // then, so a search never matches a reserved slot before it holds its key.
  logic       [Entries-1:0] reserved_q;
  logic       [Entries-1:0] valid_q;
  global_id_t               key_q      [Entries];
  local_id_t                local_id_q [Entries];
  logic       [Entries-1:0] match;

  // Reserve slots in order
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      reserved_q <= '0;
    end else if (reserve_i) begin
      reserved_q <= {reserved_q[Entries-2:0], 1'b1};
    end
  end

  assign full_o = reserved_q[Entries-1];
  assign next_slot_o = ~reserved_q & {reserved_q[Entries-2:0], 1'b1};

  // Write entries
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      valid_q <= '0;
    end else if (write_i) begin
      valid_q <= valid_q | write_slot_i;
    end
  end

  for (genvar s = 0; s < Entries; s++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (write_i && write_slot_i[s]) begin
        key_q[s] <= write_key_i;
        local_id_q[s] <= write_local_id_i;
      end
    end

    assign match[s] = valid_q[s] && (key_q[s] == search_key_i);
  end

  // Search every entry
  always_comb begin
    hit_local_id_o = '0;
    for (int unsigned s = 0; s < Entries; s++) begin
      hit_local_id_o |= match[s] ? local_id_q[s] : '0;
    end
  end

  assign hit_o = |match;

endmodule
