// Subgraph write testbench model

package gna_subgraph_write_tb_pkg;
  import gna_pkg::*;
  import gna_subgraph_pkg::*;

  localparam int unsigned MaxErrors = 20;
  localparam int unsigned MaxDegree = 32;
  localparam longint unsigned PageBytes = 4096;

  // One result on the local interface
  typedef struct {
    bit has_key;
    global_id_t key;
    local_id_t local_id;
    bit fresh;
    lookup_status_e status;
    bit row_last;
    hop_t hop;
    logic [7:0] weight;
    logic [PositionWidth-1:0] position;
    data_err_e data_err;
  } result_t;

  // Shape of one generated batch
  typedef struct {
    int unsigned hops;
    bit weights;
    int unsigned seeds;
    int unsigned distinct;
    int unsigned new_vertices[MaxHops];
    int unsigned edges[MaxHops];
    bit zero_rows;
    bit full_row;
    int unsigned vertex_spare;
    int edge_spare[MaxHops];
    bit page_end;
    int unsigned data_err_pct;
  } batch_options_t;

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  // Expected bytes of one output array
  class out_array;
    string name;
    longint unsigned base;
    int unsigned entry_bytes;
    // Hop of every burst of the array, or -1 for the vertex list, whose bursts
    // take the hop of their first entry
    int hop;
    longint unsigned capacity_bytes;
    byte unsigned data[$];
    int unsigned producer[$];
    longint unsigned last_beat;
    bit any_beat;
    int unsigned beats;

    function new(string array_name, longint unsigned array_base, int unsigned bytes_per_entry,
                 longint unsigned capacity, int array_hop);
      name = array_name;
      hop = array_hop;
      base = array_base;
      entry_bytes = bytes_per_entry;
      capacity_bytes = capacity * bytes_per_entry;
      any_beat = 0;
      beats = 0;
    endfunction

    function void add_entry(longint unsigned value, int unsigned index);
      for (int unsigned b = 0; b < entry_bytes; b++) begin
        data.push_back(byte'(value >> (8 * b)));
        producer.push_back(index);
      end
    endfunction

    function void set_entry(int unsigned entry, longint unsigned value, int unsigned index);
      while (data.size() < (entry + 1) * entry_bytes) begin
        data.push_back(8'h00);
        producer.push_back(index);
      end
      for (int unsigned b = 0; b < entry_bytes; b++) begin
        data[entry*entry_bytes+b] = byte'(value >> (8 * b));
        producer[entry*entry_bytes+b] = index;
      end
    endfunction

    function longint unsigned region_end();
      return base + ((capacity_bytes + BeatBytes - 1) / BeatBytes) * BeatBytes;
    endfunction
  endclass

  // One batch: its configuration, its result stream and the arrays the model expects
  class batch_plan;
    batch_config_t cfg;
    result_t results[$];
    out_array arrays[$];
    int unsigned hops;
    bit weights;
    int unsigned vertices[MaxHops+1];
    int unsigned edges[MaxHops+1];
    int edge_error_index;
    int unsigned edge_error_hop;
    int unsigned data_errors;
    string model_error;

    function new();
      edge_error_index = -1;
      edge_error_hop = 0;
      data_errors = 0;
      model_error = "";
    endfunction

    function string summary();
      string text;
      text = $sformatf("%0d hops, weights %s, S %0d, C %0d, n", hops, weights ? "on" : "off",
                       cfg.seed_count, cfg.vertex_capacity);
      for (int unsigned h = 0; h <= hops; h++) text = {text, $sformatf(" %0d", vertices[h])};
      text = {text, ", edges"};
      for (int unsigned h = 1; h <= hops; h++)
        text = {text, $sformatf(" %0d/%0d", edges[h], cfg.hop[h-1].edge_capacity)};
      text = {text, $sformatf(", %0d results", results.size())};
      if (data_errors > 0) text = {text, $sformatf(" (%0d with a data error)", data_errors)};
      if (edge_error_index >= 0)
        text = {text, $sformatf(", edge error at result %0d of hop %0d", edge_error_index,
                                 edge_error_hop)};
      return text;
    endfunction
  endclass

  // Generate the result stream of a random subgraph batch
  function automatic void generate_stream(batch_plan plan, batch_options_t options);
    int unsigned local_of[global_id_t];
    global_id_t key_list[$];
    global_id_t seed_keys[$];
    int unsigned count;
    result_t item;

    plan.results.delete();
    plan.hops = options.hops;
    plan.weights = options.weights;

    // Seeds, with repeats at random places after the first
    begin
      bit first[$];
      int unsigned left = options.distinct - 1;
      for (int unsigned i = 0; i < options.seeds; i++) begin
        int unsigned remaining = options.seeds - i;
        bit take = i == 0 || (left > 0 && $urandom_range(remaining - 1) < left);
        if (i > 0 && take) left--;
        first.push_back(take);
      end
      foreach (first[i]) begin
        item = random_result(0);
        item.has_key = 1;
        item.status = LookupOk;
        if (first[i]) begin
          item.key = new_key(local_of);
          count = local_of.size();
          local_of[item.key] = count;
          key_list.push_back(item.key);
          item.local_id = local_id_t'(count);
          item.fresh = 1;
        end else begin
          item.key = seed_keys[$urandom_range(seed_keys.size() - 1)];
          item.local_id = local_id_t'(local_of[item.key]);
          item.fresh = 0;
        end
        seed_keys.push_back(item.key);
        plan.results.push_back(item);
      end
    end

    // Hops, with every vertex reached so far as the frontier
    for (int unsigned h = 1; h <= options.hops; h++) begin
      int unsigned rows = local_of.size();
      int unsigned degree[$];
      int unsigned open_rows[$];
      int unsigned edges = options.edges[h-1];
      int unsigned fresh_left = options.new_vertices[h-1];
      int unsigned slot = 0;

      // Spread the edges over the rows, with the forced empty rows left out
      degree = {};
      for (int unsigned r = 0; r < rows; r++) degree.push_back(0);
      for (int unsigned r = 0; r < rows; r++)
        if (!(options.zero_rows && (r == 0 || r == rows / 2 || r == rows - 1)))
          open_rows.push_back(r);
      if (edges > MaxDegree * open_rows.size()) edges = MaxDegree * open_rows.size();
      if (options.full_row && edges >= MaxDegree && open_rows.size() > 0)
        degree[open_rows[$urandom_range(open_rows.size() - 1)]] = MaxDegree;
      count = 0;
      foreach (degree[r]) count += degree[r];
      while (count < edges) begin
        int unsigned pick = $urandom_range(open_rows.size() - 1);
        if (degree[open_rows[pick]] < MaxDegree) begin
          degree[open_rows[pick]]++;
          count++;
        end
      end
      if (fresh_left > edges) fresh_left = edges;

      foreach (degree[r]) begin
        if (degree[r] == 0) begin
          item = random_result(hop_t'(h));
          item.has_key = 0;
          item.fresh = 0;
          item.status = LookupOk;
          item.row_last = 1;
          plan.results.push_back(item);
        end
        for (int unsigned e = 0; e < degree[r]; e++) begin
          item = random_result(hop_t'(h));
          item.has_key = 1;
          item.status = LookupOk;
          item.row_last = e == degree[r] - 1;
          if (fresh_left > 0 && $urandom_range(edges - slot - 1) < fresh_left) begin
            item.key = new_key(local_of);
            count = local_of.size();
            local_of[item.key] = count;
            key_list.push_back(item.key);
            item.local_id = local_id_t'(count);
            item.fresh = 1;
            fresh_left--;
          end else begin
            count = $urandom_range(local_of.size() - 1);
            item.local_id = local_id_t'(count);
            item.key = key_list[count];
            item.fresh = 0;
          end
          slot++;
          plan.results.push_back(item);
        end
      end
    end

    if (options.data_err_pct > 0) insert_data_errors(plan, options.data_err_pct);
  endfunction

  // Put results with a data error before some results of the stream. The
  // write unit must drop them whatever their other fields say. None is fresh,
  // because the table's local IDs would then skip one.
  function automatic void insert_data_errors(batch_plan plan, int unsigned pct);
    result_t stream[$] = plan.results;
    plan.results.delete();
    plan.data_errors = 0;
    foreach (stream[i]) begin
      while (chance(pct)) begin
        result_t item = random_result(stream[i].hop);
        data_err_e kinds[3] = '{DataRange, DataRowPtr, DataEdgeCap};
        item.fresh = 0;
        item.status = LookupOk;
        item.data_err = kinds[$urandom_range(2)];
        plan.results.push_back(item);
        plan.data_errors++;
      end
      plan.results.push_back(stream[i]);
    end
  endfunction

  function automatic result_t random_result(hop_t hop);
    result_t item;
    item.has_key = 1'($urandom());
    item.key = global_id_t'($urandom());
    item.local_id = local_id_t'($urandom());
    item.fresh = 0;
    item.status = LookupOk;
    item.row_last = 1'($urandom());
    item.hop = hop;
    item.weight = 8'($urandom());
    item.position = $urandom();
    item.data_err = DataOk;
    return item;
  endfunction

  function automatic global_id_t new_key(const ref int unsigned local_of[global_id_t]);
    global_id_t key;
    do key = global_id_t'($urandom()); while (local_of.exists(key));
    return key;
  endfunction

  // Count the vertices and edges of the stream, then set the capacities
  function automatic void size_batch(batch_plan plan, batch_options_t options);
    int unsigned fresh = 0;
    foreach (plan.vertices[h]) plan.vertices[h] = 0;
    foreach (plan.edges[h]) plan.edges[h] = 0;
    foreach (plan.results[i]) begin
      result_t item = plan.results[i];
      if (item.data_err != DataOk) continue;
      if (item.fresh) fresh++;
      if (item.hop == 0) plan.vertices[0] = fresh;
      else begin
        if (item.has_key) plan.edges[item.hop]++;
        plan.vertices[item.hop] = fresh;
      end
    end
    plan.cfg.vertex_capacity = vertex_count_t'(fresh + options.vertex_spare);
    for (int unsigned h = 1; h <= MaxHops; h++) begin
      int capacity = int'(plan.edges[h]) + (h <= options.hops ? options.edge_spare[h-1] : 0);
      plan.cfg.hop[h-1].edge_capacity = (h <= options.hops && capacity > 0) ?
          EdgeCountWidth'(capacity) : EdgeCountWidth'(0);
      if (h > options.hops) plan.cfg.hop[h-1].edge_capacity = EdgeCountWidth'($urandom());
    end
  endfunction

  // Lay out the output arrays and fill the rest of the configuration
  function automatic void place_batch(batch_plan plan, batch_options_t options,
                                      ref longint unsigned cursor);
    longint unsigned capacity[$];
    longint unsigned bases[$];
    int unsigned entry_bytes[$];
    int unsigned count;

    plan.cfg.hops = hop_t'(options.hops);
    plan.cfg.edge_weight_en = options.weights;
    plan.cfg.seed_count = SeedCountWidth'(options.seeds);
    plan.cfg.vertex_count = GraphCountWidth'($urandom_range(1 << 24, 1));
    plan.cfg.seed_list_addr = random_address();
    plan.cfg.row_ptr_addr = random_address();
    plan.cfg.col_idx_addr = random_address();
    plan.cfg.edge_weight_addr = random_address();
    for (int unsigned h = 1; h <= MaxHops; h++) begin
      plan.cfg.hop[h-1].sample_seed = $urandom();
      plan.cfg.hop[h-1].fanout = FanoutWidth'($urandom_range(MaxFanout, 1));
      plan.cfg.hop[h-1].row_ptr_addr = random_address();
      plan.cfg.hop[h-1].col_idx_addr = random_address();
      plan.cfg.hop[h-1].edge_weight_addr = random_address();
    end

    // Capacities in entries, in the order of the array list
    capacity.push_back(options.seeds);
    capacity.push_back(plan.cfg.vertex_capacity);
    for (int unsigned h = 1; h <= options.hops; h++) begin
      capacity.push_back(longint'(plan.cfg.vertex_capacity) + 1);
      capacity.push_back(plan.cfg.hop[h-1].edge_capacity);
      if (options.weights) capacity.push_back(plan.cfg.hop[h-1].edge_capacity);
    end
    entry_bytes = {4, 4};
    for (int unsigned h = 1; h <= options.hops; h++) begin
      entry_bytes.push_back(4);
      entry_bytes.push_back(4);
      if (options.weights) entry_bytes.push_back(1);
    end

    // Place each array after the last, 256-byte aligned, or just below a page end
    foreach (capacity[a]) begin
      longint unsigned bytes = capacity[a] * entry_bytes[a];
      longint unsigned base = (cursor + 255) & ~longint'(255);
      base += 256 * $urandom_range(2);
      if (options.page_end) begin
        longint unsigned page = (base + PageBytes - 1) & ~(PageBytes - 1);
        base = page + PageBytes - 256 * $urandom_range(3, 1);
      end
      bases.push_back(base);
      cursor = base + bytes + 64;
    end
    if (cursor >= (longint'(1) << AddrWidth) - (longint'(1) << 24))
      cursor = longint'($urandom_range(255)) << 16;

    plan.cfg.seed_map_addr = addr_t'(bases[0]);
    plan.cfg.vertex_list_addr = addr_t'(bases[1]);
    count = 2;
    for (int unsigned h = 1; h <= options.hops; h++) begin
      plan.cfg.hop[h-1].row_ptr_addr = addr_t'(bases[count]);
      plan.cfg.hop[h-1].col_idx_addr = addr_t'(bases[count+1]);
      count += 2;
      if (options.weights) begin
        plan.cfg.hop[h-1].edge_weight_addr = addr_t'(bases[count]);
        count++;
      end
    end
  endfunction

  function automatic addr_t random_address();
    return addr_t'({$urandom(), 8'h00});
  endfunction

  // Reference model: the bytes of every output array, from the result stream
  // and the configuration alone. Each byte keeps the index of the result that
  // completes it, so a cut at a stop or an error tells what may be written.
  function automatic void model_arrays(batch_plan plan);
    out_array seed_map;
    out_array vertex_list;
    out_array row_ptr[MaxHops+1];
    out_array col_idx[MaxHops+1];
    out_array weight[MaxHops+1];
    int unsigned hops = plan.cfg.hops;
    bit weights = plan.cfg.edge_weight_en;
    int unsigned hop_edges[MaxHops+1];
    int unsigned row_edges;
    int unsigned current_hop;
    int unsigned seeds_seen;

    plan.arrays.delete();
    plan.edge_error_index = -1;
    plan.model_error = "";
    seed_map = new("seed map", plan.cfg.seed_map_addr, 4, plan.cfg.seed_count, 0);
    vertex_list = new("vertex list", plan.cfg.vertex_list_addr, 4, plan.cfg.vertex_capacity, -1);
    plan.arrays.push_back(seed_map);
    plan.arrays.push_back(vertex_list);
    for (int unsigned h = 1; h <= hops; h++) begin
      row_ptr[h] = new($sformatf("row pointers of hop %0d", h), plan.cfg.hop[h-1].row_ptr_addr, 4,
                       longint'(plan.cfg.vertex_capacity) + 1, h);
      col_idx[h] = new($sformatf("column indices of hop %0d", h), plan.cfg.hop[h-1].col_idx_addr,
                       4, plan.cfg.hop[h-1].edge_capacity, h);
      plan.arrays.push_back(row_ptr[h]);
      plan.arrays.push_back(col_idx[h]);
      if (weights) begin
        weight[h] = new($sformatf("edge weights of hop %0d", h), plan.cfg.hop[h-1].edge_weight_addr,
                        1, plan.cfg.hop[h-1].edge_capacity, h);
        plan.arrays.push_back(weight[h]);
      end
      hop_edges[h] = 0;
    end

    current_hop = 0;
    seeds_seen = 0;
    row_edges = 0;
    foreach (plan.results[i]) begin
      result_t item = plan.results[i];
      int unsigned h = item.hop;

      // A result with a data error leaves no trace in any array
      if (item.data_err != DataOk) continue;

      // Open the arrays of a new hop with row pointer 0
      if (h != current_hop) begin
        if (h != current_hop + 1 || h > hops) begin
          plan.model_error = $sformatf("result %0d of hop %0d after hop %0d", i, h, current_hop);
          return;
        end
        current_hop = h;
        row_edges = 0;
        row_ptr[h].add_entry(0, i);
      end

      // Grow the vertex list
      if (item.fresh) begin
        if (item.local_id != vertex_list.data.size() / 4) begin
          plan.model_error = $sformatf("fresh result %0d has local ID %0d, expected %0d", i,
                                       item.local_id, vertex_list.data.size() / 4);
          return;
        end
        vertex_list.add_entry(longint'(item.key), i);
      end

      if (h == 0) begin
        seed_map.add_entry(longint'(item.local_id), i);
        seeds_seen++;
      end else begin
        if (item.has_key && item.status == LookupOk) begin
          if (hop_edges[h] >= plan.cfg.hop[h-1].edge_capacity) begin
            plan.edge_error_index = i;
            plan.edge_error_hop = h;
            return;
          end
          col_idx[h].add_entry(longint'(item.local_id), i);
          if (weights) weight[h].add_entry(longint'(item.weight), i);
          hop_edges[h]++;
          row_edges++;
        end
        if (item.row_last) row_ptr[h].add_entry(longint'(hop_edges[h]), i);
      end
    end
  endfunction

  // Build a whole batch from its options
  function automatic batch_plan make_batch(batch_options_t options, ref longint unsigned cursor);
    batch_plan plan = new();
    generate_stream(plan, options);
    size_batch(plan, options);
    place_batch(plan, options, cursor);
    model_arrays(plan);
    return plan;
  endfunction

endpackage
