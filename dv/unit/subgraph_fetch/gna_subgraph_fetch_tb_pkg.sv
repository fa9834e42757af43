// Subgraph fetch testbench reference

package gna_subgraph_fetch_tb_pkg;
  import gna_subgraph_pkg::*;

  localparam logic [3:0][31:0] HashConstant = {
    32'h5CEDC834, 32'hF39CC060, 32'h7F4A7C15, 32'h9E3779B9
  };

  // One key item as the table must see it
  typedef struct {
    bit          has_key;
    bit [23:0]   key;
    bit          row_last;
    bit [1:0]    hop;
    bit [7:0]    weight;
    bit [31:0]   position;
    data_err_e   data_err;
    // Fields that the contract leaves open for the item
    bit          check_key;
    bit          check_weight;
    bit          check_position;
    int unsigned vertex;
  } key_item_t;

  // One frontier item
  typedef struct {
    bit [1:0]  hop;
    bit [31:0] vertex;
    bit [31:0] position;
    bit [31:0] rp_lo;
    bit [31:0] rp_hi;
  } front_item_t;

  function automatic bit [31:0] rotate_right(bit [31:0] x, int unsigned n);
    return (x >> n) | (x << (32 - n));
  endfunction

  // ARX hash of the sampler
  function automatic bit [31:0] arx_hash(bit [31:0] v, int unsigned s, bit [31:0] seed);
    bit [31:0] x;
    bit [31:0] y;
    x = v;
    y = seed ^ (32'(s) << 27);
    for (int r = 0; r < 4; r++) begin
      x = rotate_right(x, 8) + y;
      x = x ^ HashConstant[r];
      y = rotate_right(y, 29) ^ x;
    end
    return y;
  endfunction

  // Sampled edge positions of one vertex, in stratum order
  function automatic void sample_positions(bit [31:0] v, bit [31:0] start, bit [31:0] degree,
                                           int unsigned limit, bit [31:0] seed,
                                           ref longint unsigned positions[$]);
    positions.delete();
    if (degree <= limit) begin
      for (longint unsigned e = 0; e < degree; e++) begin
        positions.push_back(longint'(start) + e);
      end
      return;
    end
    for (int unsigned s = 0; s < limit; s++) begin
      longint unsigned lo;
      longint unsigned hi;
      longint unsigned x;
      lo = (longint'(s) * degree) / limit;
      hi = (longint'(s + 1) * degree) / limit;
      x  = longint'(arx_hash(v, s, seed));
      positions.push_back(longint'(start) + lo + ((x * (hi - lo)) >> 32));
    end
  endfunction

  // Mix a 64-bit value into 32 bits for memory contents
  function automatic bit [31:0] mix(longint unsigned value, bit [31:0] salt);
    longint unsigned z;
    z = value ^ (longint'(salt) << 17) ^ 64'h9E3779B97F4A7C15;
    z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
    z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
    z = z ^ (z >> 31);
    return z[31:0];
  endfunction

endpackage
