// Hash table reference model

package ty_hash_ref_pkg;
  import ty_pta_pkg::*;

  localparam int NUM_BUCKETS = 4096;
  localparam int NUM_WAYS = 4;
  localparam int NUM_STASH = 16;
  localparam int CAND_LIMIT = 256;

  typedef struct {
    bit          valid;
    voxel_key_t  key;
    int unsigned base;
    int unsigned count;
  } ref_entry_t;

  typedef struct {
    int unsigned off;
    int unsigned page;
    int unsigned page_count;
    int unsigned use_count;
  } ref_page_t;

  typedef struct {
    int unsigned n_pages;
    bit          capped;
    ref_page_t   pages[$];
  } ref_group_t;

  // Row masks of the interface specification, bit i of table t in ROW_MASK[t][i]
  localparam longint unsigned ROW_MASK[2][9] = '{
      '{
          64'hFE1D_1CFA_EA28,
          64'hB528_4070_347B,
          64'h42BE_345E_1FD8,
          64'h217A_788D_64B8,
          64'h421F_2B96_9463,
          64'h5E76_ACAF_1D51,
          64'h6F78_9C5E_2ECF,
          64'h6F04_D1A5_49CA,
          64'hA27B_14C8_1458
      },
      '{
          64'h8DB9_4ED2_AE45,
          64'hA61B_8D78_0701,
          64'h87B6_AE6C_083A,
          64'h11A4_31A9_53D6,
          64'h1FD6_2C5A_F6C8,
          64'hD103_44B3_A296,
          64'h9202_B148_1552,
          64'h3DDD_6074_0D3A,
          64'hEE36_0A03_81E4
      }
  };

  // Placement as the specification states it
  function automatic int unsigned key_bank(voxel_key_t key);
    int sum;
    sum = int'(key.x) + int'(key.y) + int'(key.z);
    return ((sum % 4) + 4) % 4;
  endfunction

  function automatic int unsigned key_row(voxel_key_t key, int unsigned choice);
    longint unsigned packed_key;
    int unsigned row;
    packed_key = (longint'(key.z) & 64'hffff) << 32 | (longint'(key.y) & 64'hffff) << 16 |
        (longint'(key.x) & 64'hffff);
    row = 0;
    for (int i = 0; i < 9; i++) begin
      longint unsigned selected;
      int ones;
      selected = packed_key & ROW_MASK[choice][i];
      ones = $countones(selected);
      row += (ones % 2) << i;
    end
    return row;
  endfunction

  function automatic int unsigned key_bucket(voxel_key_t key, int unsigned choice);
    return (key_bank(key) * 2 + choice) * 512 + key_row(key, choice);
  endfunction

  function automatic voxel_key_t make_key(int x, int y, int z);
    voxel_key_t key;
    key.x = coord_t'(x);
    key.y = coord_t'(y);
    key.z = coord_t'(z);
    return key;
  endfunction

  function automatic voxel_key_t quantize(int x, int y, int z, int unsigned shift);
    return make_key(x >>> shift, y >>> shift, z >>> shift);
  endfunction

  class hash_ref;
    ref_entry_t buckets[NUM_BUCKETS][NUM_WAYS];
    ref_entry_t stash[NUM_STASH];
    int unsigned stash_used;
    int unsigned voxels;
    int unsigned total_pages;

    function new();
      clear();
    endfunction

    function void clear();
      foreach (buckets[b, w]) buckets[b][w] = '{valid: 0, key: '0, base: 0, count: 0};
      foreach (stash[s]) stash[s] = '{valid: 0, key: '0, base: 0, count: 0};
      stash_used = 0;
      voxels = 0;
      total_pages = 0;
    endfunction

    function int unsigned used_ways(int unsigned bucket);
      int unsigned used = 0;
      for (int w = 0; w < NUM_WAYS; w++) if (buckets[bucket][w].valid) used++;
      return used;
    endfunction

    // Find a key: 0 none, 1 bucket, 2 stash
    function int find(voxel_key_t key, output int unsigned bucket, output int unsigned slot);
      for (int t = 0; t < 2; t++) begin
        bucket = key_bucket(key, t);
        for (int w = 0; w < NUM_WAYS; w++) begin
          if (buckets[bucket][w].valid && buckets[bucket][w].key == key) begin
            slot = w;
            return 1;
          end
        end
      end
      for (int s = 0; s < NUM_STASH; s++) begin
        if (stash[s].valid && stash[s].key == key) begin
          slot = s;
          return 2;
        end
      end
      return 0;
    endfunction

    // Insert one point; returns 0 on TABLE_FULL
    function bit insert(voxel_key_t key, output int unsigned rank);
      int unsigned bucket;
      int unsigned slot;
      int where;
      int unsigned b0;
      int unsigned b1;
      int unsigned pick;
      where = find(key, bucket, slot);
      if (where == 1) begin
        rank = buckets[bucket][slot].count;
        buckets[bucket][slot].count++;
        return 1;
      end
      if (where == 2) begin
        rank = stash[slot].count;
        stash[slot].count++;
        return 1;
      end
      rank = 0;
      b0   = key_bucket(key, 0);
      b1   = key_bucket(key, 1);
      pick = (used_ways(b1) < used_ways(b0)) ? b1 : b0;
      for (int w = 0; w < NUM_WAYS; w++) begin
        if (!buckets[pick][w].valid) begin
          buckets[pick][w] = '{valid: 1, key: key, base: 0, count: 1};
          voxels++;
          return 1;
        end
      end
      for (int s = 0; s < NUM_STASH; s++) begin
        if (!stash[s].valid) begin
          stash[s] = '{valid: 1, key: key, base: 0, count: 1};
          stash_used++;
          voxels++;
          return 1;
        end
      end
      return 0;
    endfunction

    // Allocation walk in bucket number order, then the stash
    function int unsigned walk();
      int unsigned total = 0;
      for (int b = 0; b < NUM_BUCKETS; b++) begin
        for (int w = 0; w < NUM_WAYS; w++) begin
          if (buckets[b][w].valid) begin
            buckets[b][w].base = total;
            total += (buckets[b][w].count + 7) / 8;
          end
        end
      end
      for (int s = 0; s < NUM_STASH; s++) begin
        if (stash[s].valid) begin
          stash[s].base = total;
          total += (stash[s].count + 7) / 8;
        end
      end
      total_pages = total;
      return total;
    endfunction

    function bit lookup(voxel_key_t key, output int unsigned base, output int unsigned count);
      int unsigned bucket;
      int unsigned slot;
      int where;
      where = find(key, bucket, slot);
      base  = 0;
      count = 0;
      if (where == 1) begin
        base  = buckets[bucket][slot].base;
        count = buckets[bucket][slot].count;
      end else if (where == 2) begin
        base  = stash[slot].base;
        count = stash[slot].count;
      end
      return where != 0;
    endfunction

    // Page list of the 27 voxels around a voxel
    function ref_group_t expand(voxel_key_t center);
      ref_group_t  group;
      int unsigned cand = 0;
      int unsigned total = 0;
      group.n_pages = 0;
      group.capped  = 0;
      for (int o = 0; o < 27; o++) begin
        int dx;
        int dy;
        int dz;
        int nx;
        int ny;
        int nz;
        int unsigned base;
        int unsigned count;
        int index;
        if (o == 0) begin
          dx = 0;
          dy = 0;
          dz = 0;
        end else begin
          index = (o <= 13) ? o - 1 : o;
          dx = index % 3 - 1;
          dy = (index / 3) % 3 - 1;
          dz = index / 9 - 1;
        end
        nx = int'(center.x) + dx;
        ny = int'(center.y) + dy;
        nz = int'(center.z) + dz;
        if (nx < -32768 || nx > 32767 || ny < -32768 || ny > 32767 || nz < -32768 || nz > 32767)
          continue;
        if (!lookup(make_key(nx, ny, nz), base, count)) continue;
        total += count;
        for (int p = 0; p < (count + 7) / 8; p++) begin
          ref_page_t   page;
          int unsigned points;
          points = (count - 8 * p > 8) ? 8 : count - 8 * p;
          if (cand >= CAND_LIMIT) break;
          page.off = o;
          page.page = base + p;
          page.page_count = points;
          page.use_count = (points > CAND_LIMIT - cand) ? CAND_LIMIT - cand : points;
          cand += page.use_count;
          group.pages.push_back(page);
        end
      end
      group.n_pages = group.pages.size();
      group.capped  = total > CAND_LIMIT;
      return group;
    endfunction
  endclass

endpackage
