// Subgraph table testbench model

package gna_subgraph_table_tb_pkg;
  import gna_subgraph_pkg::*;

  localparam int unsigned KeyMask = (1 << GlobalIdWidth) - 1;
  localparam int unsigned EpochLast = (1 << EpochWidth) - 1;
  localparam int unsigned MaxErrors = 20;

  // Where a key was placed
  typedef enum int {
    PLACE_TABLE0,
    PLACE_TABLE1,
    PLACE_STASH,
    PLACE_NONE
  } place_e;

  // One item offered on the key interface
  typedef struct {
    bit has_key;
    global_id_t key;
    bit row_last;
    hop_t hop;
    logic [7:0] weight;
    logic [PositionWidth-1:0] position;
    data_err_e data_err;
  } table_item_t;

  // One result expected on the local interface
  typedef struct {
    table_item_t item;
    local_id_t local_id;
    bit fresh;
    lookup_status_e status;
    longint accepted_at;
  } table_result_t;

  // Inverse of an odd multiplier modulo 2^24
  function automatic longint unsigned hash_inverse(longint unsigned multiplier);
    longint unsigned inverse;
    inverse = multiplier;
    repeat (5) inverse = (inverse * ((2 - multiplier * inverse) & KeyMask)) & KeyMask;
    return inverse;
  endfunction

  // Every key of one bucket of one sub-table. The inverse of the multiplier
  // only lists the candidates, and the package's hash decides.
  function automatic void bucket_keys(input int unsigned table_index, input int unsigned bucket,
                                      ref global_id_t keys[$]);
    longint unsigned inverse;
    global_id_t key;
    keys.delete();
    inverse = hash_inverse(table_index == 0 ? HashMultiplier0 : HashMultiplier1);
    for (int unsigned low = 0; low < (1 << TagWidth); low++) begin
      key = global_id_t'((((longint'(bucket) << TagWidth) | low) * inverse) & KeyMask);
      if (key_bucket(key, table_index) == bucket_t'(bucket)) keys.push_back(key);
    end
  endfunction

  // Reference model of the table: lookups made one at a time in order
  class table_model;
    int unsigned local_ids[global_id_t];
    place_e places[global_id_t];
    longint inserted_at[global_id_t];
    int unsigned fill0[int unsigned];
    int unsigned fill1[int unsigned];
    longint bucket_insert_at0[int unsigned];
    longint bucket_insert_at1[int unsigned];
    global_id_t vertex_list[$];
    int unsigned stash_used;
    int unsigned capacity;
    int unsigned epoch;
    bit running;
    bit failed;
    bit stopped;
    int unsigned lookups;
    int unsigned stash_inserts;

    string test;
    int errors;
    int total_errors;
    int unsigned hits[string];

    function new();
      epoch = 0;
      running = 0;
      clear_batch();
    endfunction

    function void clear_batch();
      local_ids.delete();
      places.delete();
      inserted_at.delete();
      fill0.delete();
      fill1.delete();
      bucket_insert_at0.delete();
      bucket_insert_at1.delete();
      vertex_list.delete();
      stash_used = 0;
      failed = 0;
      stopped = 0;
      lookups = 0;
      stash_inserts = 0;
    endfunction

    function void reset();
      epoch = 0;
      running = 0;
      clear_batch();
    endfunction

    function void start_batch(int unsigned batch_capacity);
      clear_batch();
      capacity = batch_capacity;
      epoch = epoch % EpochLast + 1;
      running = 1;
    endfunction

    function void fail(string message);
      errors++;
      total_errors++;
      if (errors <= MaxErrors) $display("ERROR %s: %s", test, message);
    endfunction

    function void hit(string corner);
      if (hits.exists(corner)) hits[corner]++;
      else hits[corner] = 1;
    endfunction

    function int unsigned hit_count(string corner);
      return hits.exists(corner) ? hits[corner] : 0;
    endfunction

    function int unsigned count0(global_id_t key);
      int unsigned bucket = key_bucket(key, 0);
      return fill0.exists(bucket) ? fill0[bucket] : 0;
    endfunction

    function int unsigned count1(global_id_t key);
      int unsigned bucket = key_bucket(key, 1);
      return fill1.exists(bucket) ? fill1[bucket] : 0;
    endfunction

    // Place a new key would take, without inserting it
    function place_e place_of(global_id_t key);
      int unsigned left = count0(key);
      int unsigned right = count1(key);
      if (left < BucketEntries || right < BucketEntries) return left <= right ? PLACE_TABLE0 : PLACE_TABLE1;
      if (stash_used < StashEntries) return PLACE_STASH;
      return PLACE_NONE;
    endfunction

    function bit knows(global_id_t key);
      return local_ids.exists(key);
    endfunction

    // One lookup at the given cycle
    function table_result_t lookup(table_item_t item, longint at);
      table_result_t result;
      place_e place;
      int unsigned bucket0;
      int unsigned bucket1;
      result.item = item;
      result.accepted_at = at;
      result.local_id = '0;
      result.fresh = 0;
      result.status = LookupOk;
      if (!item.has_key) return result;
      lookups++;
      bucket0 = key_bucket(item.key, 0);
      bucket1 = key_bucket(item.key, 1);

      // Hit
      if (local_ids.exists(item.key)) begin
        result.local_id = local_id_t'(local_ids[item.key]);
        if (places[item.key] == PLACE_STASH) hit("hit in the stash");
        if (places[item.key] == PLACE_TABLE1) hit("hit in sub-table 1");
        if (at - inserted_at[item.key] <= 32) hit($sformatf("hit %0d cycles after the insert", at - inserted_at[item.key]));
        return result;
      end

      // Miss at the vertex capacity
      if (vertex_list.size() >= capacity) begin
        result.status = LookupVertexCapacity;
        failed = 1;
        if (place_of(item.key) == PLACE_NONE) hit("capacity with the stash full");
        hit("vertex capacity");
        return result;
      end

      // Insert
      place = place_of(item.key);
      if (place == PLACE_NONE) begin
        result.status = LookupOverflow;
        failed = 1;
        hit("overflow");
        return result;
      end
      if (place == PLACE_TABLE0 && count0(item.key) == count1(item.key)) hit("tie to sub-table 0");
      if (place == PLACE_TABLE0 && bucket_insert_at0.exists(bucket0) && at - bucket_insert_at0[bucket0] <= 32)
        hit($sformatf("insert %0d cycles after one into the same bucket", at - bucket_insert_at0[bucket0]));
      if (place == PLACE_TABLE1 && bucket_insert_at1.exists(bucket1) && at - bucket_insert_at1[bucket1] <= 32)
        hit($sformatf("insert %0d cycles after one into the same bucket", at - bucket_insert_at1[bucket1]));
      case (place)
        PLACE_TABLE0: begin
          fill0[bucket0] = count0(item.key) + 1;
          bucket_insert_at0[bucket0] = at;
          if (fill0[bucket0] == BucketEntries) hit("bucket filled");
        end
        PLACE_TABLE1: begin
          fill1[bucket1] = count1(item.key) + 1;
          bucket_insert_at1[bucket1] = at;
          hit("insert into sub-table 1");
          if (fill1[bucket1] == BucketEntries) hit("bucket filled");
        end
        default: begin
          stash_used++;
          stash_inserts++;
          hit("stash insert");
          if (stash_used == StashEntries) hit("stash filled");
        end
      endcase
      result.local_id = local_id_t'(vertex_list.size());
      result.fresh = 1;
      local_ids[item.key] = vertex_list.size();
      places[item.key] = place;
      inserted_at[item.key] = at;
      vertex_list.push_back(item.key);
      if (vertex_list.size() == capacity) hit("vertex capacity reached");
      return result;
    endfunction

    // Keys of the bucket pairs of four buckets of each sub-table, in an
    // order in which every insert lands in a bucket until all eight are full,
    // then the keys left over. Returns 0 when the buckets cannot be filled.
    function bit plan_fill(input int unsigned buckets0[4], input int unsigned buckets1[4],
                           ref global_id_t order[$], ref global_id_t spare[$]);
      global_id_t keys[$];
      global_id_t pool[$];
      int unsigned plan0[int unsigned];
      int unsigned plan1[int unsigned];
      order.delete();
      spare.delete();
      foreach (buckets0[i]) begin
        plan0[buckets0[i]] = 0;
        plan1[buckets1[i]] = 0;
      end
      foreach (buckets0[i]) begin
        bucket_keys(0, buckets0[i], keys);
        foreach (keys[k]) if (plan1.exists(key_bucket(keys[k], 1))) pool.push_back(keys[k]);
      end

      // Fill level by level. A key of a sub-table 0 bucket meets a tie and
      // lands there, then a key of a sub-table 1 bucket meets a fuller
      // partner and lands there. Random picks spread the use of the pool.
      for (int unsigned level = 0; level < BucketEntries; level++) begin
        for (int side = 0; side < 2; side++) begin
          for (int i = 0; i < 4; i++) begin
            int found;
            int candidates[$];
            int unsigned bucket = side == 0 ? buckets0[i] : buckets1[i];
            foreach (pool[k]) if (key_bucket(pool[k], side) == bucket) candidates.push_back(k);
            if (candidates.size() == 0) return 0;
            found = candidates[$urandom_range(candidates.size() - 1)];
            if (side == 0 && plan0[bucket] > plan1[key_bucket(pool[found], 1)]) return 0;
            if (side == 1 && plan0[key_bucket(pool[found], 0)] <= plan1[bucket]) return 0;
            if (side == 0) plan0[bucket]++;
            else plan1[bucket]++;
            order.push_back(pool[found]);
            pool.delete(found);
          end
        end
      end
      spare = pool;
      return 1;
    endfunction
  endclass

endpackage
