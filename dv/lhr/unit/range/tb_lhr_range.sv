// Ranging unit testbench

module tb_lhr_range;
  import ty_lhr_pkg::*;
  import ty_lhr_sine_pkg::*;

  localparam int unsigned RUN_LIMIT = 3_000_000;
  localparam int unsigned STALL_LIMIT = 20_000;
  localparam int unsigned MAX_ERRORS = 50;
  localparam int unsigned RECORD_LATENCY_MAX = 32;
  localparam longint FILT_MAX = (longint'(1) << FILT_W) - 1;
  localparam longint RANGE_TOP = (longint'(1) << RANGE_W) - 1;
  localparam real PI = 3.14159265358979323846;

  // Return shapes
  localparam int unsigned SHAPE_RANDOM = 0;
  localparam int unsigned SHAPE_SMALL = 1;
  localparam int unsigned SHAPE_CORNER = 2;

  // Configurations
  localparam int unsigned CFG_REAL = 0;
  localparam int unsigned CFG_RANDOM = 1;
  localparam int unsigned CFG_CLAMP = 2;
  localparam int unsigned CFG_EDGE = 3;

  logic                  i_clk = 1'b0;
  logic                  rst_n = 1'b0;
  cfg_t                  cfg;
  logic                  stop = 1'b0;
  logic                  halted = 1'b0;
  logic                  meta_valid = 1'b0;
  logic                  meta_ready;
  col_meta_t             meta_in;
  logic                  reset_meta_valid = 1'b0;
  col_meta_t             reset_meta;
  logic                  dut_meta_valid;
  col_meta_t             dut_meta;
  logic      [LANES-1:0] ret_valid = '0;
  logic      [LANES-1:0] ret_ready;
  ret_t      [LANES-1:0] ret_in;
  logic                  rec_valid;
  logic                  rec_ready = 1'b0;
  rec_t                  rec;
  cnt_evt_t              cnt;
  logic                  busy;

  always #1 i_clk = !i_clk;

  // Offer random metadata in reset, where the ready may be high, unless the bench offers a
  // column's metadata across the end of reset
  assign dut_meta_valid = (rst_n || meta_in_reset) ? meta_valid : reset_meta_valid;
  assign dut_meta       = (rst_n || meta_in_reset) ? meta_in : reset_meta;

  ty_lhr_range u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_cfg       (cfg),
      .i_stop      (stop),
      .i_halted    (halted),
      .i_meta_valid(dut_meta_valid),
      .o_meta_ready(meta_ready),
      .i_meta      (dut_meta),
      .i_ret_valid (ret_valid),
      .o_ret_ready (ret_ready),
      .i_ret       (ret_in),
      .o_rec_valid (rec_valid),
      .i_rec_ready (rec_ready),
      .o_rec       (rec),
      .o_cnt       (cnt),
      .o_busy      (busy)
  );

  // A column as the peak lanes and ingest would give it
  class column_c;
    col_meta_t meta;
    ret_t      rets [LANES][$];
  endclass

  typedef struct {
    int unsigned         column;
    logic [RECORD_W-1:0] data;
  } exp_rec_t;

  // Knobs
  int unsigned             meta_pct = 100;
  int unsigned             lane_pct             [       LANES] = '{100, 100, 100, 100};
  int unsigned             rec_pct = 100;
  int unsigned             halt_pct = 0;
  int unsigned             shape = SHAPE_RANDOM;
  bit                      az_edges = 1'b0;
  bit                      check_rate = 1'b0;
  bit                      meta_in_reset = 1'b0;

  // Bench state
  int unsigned             errors = 0;
  int unsigned             cycle = 0;
  int unsigned             idle_cycles = 0;
  int unsigned             column_seq = 0;
  int unsigned             points_seen = 0;
  int unsigned             columns_seen = 0;
  int unsigned             point_pulses = 0;
  int unsigned             stop_cycle = 0;
  bit                      stop_seen = 1'b0;
  bit                      in_reset = 1'b0;
  int unsigned             halt_records = 0;
  bit                      halted_q = 1'b0;
  bit                      point_q = 1'b0;
  logic        [LANES-1:0] held_q = '0;
  column_c                 pending              [           $];
  ret_t                    lane_q               [       LANES]                         [$];
  int unsigned             lane_col_q           [       LANES]                         [$];
  exp_rec_t                exp_lane             [       LANES]                         [$];
  exp_rec_t                exp_col              [           $];
  int unsigned             skips                [       LANES];
  int                      first_take           [int unsigned];
  int                      last_take            [int unsigned];
  int unsigned             takes                [int unsigned];
  int                      end_take             [int unsigned];
  int                      record_cycle         [int unsigned];
  bit                      closing = 1'b0;
  int unsigned             rate_columns = 0;
  longint                  sin_ref              [SINE_ENTRIES];

  function automatic bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
    if (errors >= MAX_ERRORS) begin
      $display("tb_lhr_range: FAILED, stopped after %0d errors", errors);
      $finish;
    end
  endtask

  // ---------------------------------------------------------------- reference arithmetic

  // Build the sine table from its definition
  task automatic build_sine();
    for (int k = 0; k < SINE_ENTRIES; k++) begin
      real value;
      value = $floor(32768.0 * $sin(2.0 * PI * k / 4096.0) + 0.5);
      sin_ref[k] = (value > 32767.0) ? 32767 : longint'(value);
    end
  endtask

  function automatic longint sine_of(int code);
    int quadrant;
    int index;
    quadrant = (code >> 10) & 3;
    index = code & 1023;
    case (quadrant)
      0: return sin_ref[index];
      1: return sin_ref[1024-index];
      2: return -sin_ref[index];
      default: return -sin_ref[1024-index];
    endcase
  endfunction

  function automatic longint sat16(longint value, ref bit clip);
    if (value > 32767) begin
      clip = 1'b1;
      return 32767;
    end
    if (value < -32768) begin
      clip = 1'b1;
      return -32768;
    end
    return value;
  endfunction

  function automatic logic [RECORD_W-1:0] ref_point(ret_t r, int lane, col_meta_t m);
    longint p, q, u, t, rr, range, hz, x, y, z, cos_az, sin_az, ambient, intensity;
    int          ch;
    int          az;
    bit          range_clip;
    bit          coord_clip;
    logic [63:0] word0;
    logic [63:0] word1;

    // Sub-bin offset and range
    p = longint'(r.f_peak) - longint'(r.f_prev);
    q = longint'(r.f_peak) - longint'(r.f_next);
    u = (129 * p + q) / (2 * p + 2 * q);
    ch = lane * 4 + int'(r.channel);
    t = (longint'(cfg.gate_start) << 6) + ((64 * longint'(r.bin) + u) << cfg.bin_shift);
    rr = ((t * longint'(cfg.range_scale)) >>> 22) - longint'($signed(cfg.chan[ch].range_offset));
    range = rr;
    range_clip = 1'b0;
    if (rr < 0) begin
      range = 0;
      range_clip = 1'b1;
    end else if (rr > RANGE_TOP) begin
      range = RANGE_TOP;
      range_clip = 1'b1;
    end

    // Direction and coordinates
    az = (int'(m.azimuth) + int'(cfg.chan[ch].az_offset)) % 4096;
    sin_az = sine_of(az);
    cos_az = sine_of((az + 1024) % 4096);
    coord_clip = 1'b0;
    hz = (range * longint'($signed(cfg.chan[ch].cos_el))) >>> 15;
    x = sat16((hz * cos_az) >>> (15 + cfg.out_shift), coord_clip);
    y = sat16((hz * sin_az) >>> (15 + cfg.out_shift), coord_clip);
    z = sat16((range * longint'($signed(cfg.chan[ch].sin_el))) >>> (15 + cfg.out_shift),
              coord_clip);

    // Intensity and ambient
    ambient = longint'(m.total[ch]) >> 4;
    intensity = (longint'(r.count) << 6) - ambient;
    if (intensity < 0) intensity = 0;

    word0 = '0;
    word0[15:0] = x[15:0];
    word0[31:16] = y[15:0];
    word0[47:32] = z[15:0];
    word0[63:48] = intensity[15:0];
    word1 = '0;
    word1[17:0] = range[17:0];
    word1[21:18] = ch[3:0];
    word1[23:22] = r.rank;
    word1[39:24] = ambient[15:0];
    word1[49:40] = r.bin;
    word1[56:50] = u[6:0];
    word1[57] = m.saturated[ch];
    word1[58] = range_clip;
    word1[59] = coord_clip;
    word1[63:62] = 2'd0;
    return {word1, word0};
  endfunction

  function automatic logic [RECORD_W-1:0] ref_column(col_meta_t m, int points);
    logic [63:0] word0;
    logic [63:0] word1;
    word0 = '0;
    word0[15:0] = m.number;
    word0[27:16] = m.azimuth;
    word0[47:32] = m.shots;
    word0[63:48] = 16'(points);
    word1 = '0;
    word1[15:0] = m.saturated;
    word1[31:16] = m.dropped;
    word1[63:62] = 2'd1;
    return {word1, word0};
  endfunction

  function automatic string describe(logic [RECORD_W-1:0] data);
    if (data[127:126] == 2'd1) begin
      return $sformatf(
          "column %0d az %0d shots %0d points %0d sat %h dropped %0d",
          data[15:0],
          data[27:16],
          data[47:32],
          data[63:48],
          data[79:64],
          data[95:80]
      );
    end
    return $sformatf(
        "x %0d y %0d z %0d int %0d range %0d ch %0d rank %0d amb %0d bin %0d u %0d flags %b",
        $signed(
            data[15:0]
        ),
        $signed(
            data[31:16]
        ),
        $signed(
            data[47:32]
        ),
        data[63:48],
        data[81:64],
        data[85:82],
        data[87:86],
        data[103:88],
        data[113:104],
        data[120:114],
        data[123:121]
    );
  endfunction

  // ---------------------------------------------------------------- stimulus

  function automatic logic [TRIG_W-1:0] pick_trig(int unsigned mode);
    int unsigned roll;
    roll = $urandom % 8;
    if (mode == CFG_REAL && roll < 6) return TRIG_W'(31000 + $urandom % 1768);
    case (roll)
      0: return 16'h8000;
      1: return 16'h7FFF;
      2: return 16'h0000;
      3: return 16'h8001;
      default: return TRIG_W'($urandom);
    endcase
  endfunction

  task automatic make_cfg(int unsigned mode);
    cfg = '0;
    cfg.chan_enable = CHANNELS'($urandom);
    cfg.num_returns = 3'(1 + $urandom % RETURNS);
    cfg.weight = {$urandom, $urandom};
    cfg.ring_base = 28'($urandom);
    cfg.gate_start = TDC_W'($urandom);
    cfg.bin_shift = BIN_SHIFT_W'($urandom);
    cfg.out_shift = OUT_SHIFT_W'($urandom);
    case (mode)
      CFG_REAL: begin
        cfg.gate_start  = TDC_W'($urandom % 512);
        cfg.bin_shift   = BIN_SHIFT_W'($urandom % 2);
        cfg.range_scale = RANGE_SCALE_W'(400_000 + $urandom % 600_000);
        cfg.out_shift   = OUT_SHIFT_W'($urandom % 3);
      end
      CFG_CLAMP: begin
        cfg.gate_start  = chance(50) ? '0 : '1;
        cfg.range_scale = chance(50) ? '1 : RANGE_SCALE_W'(4_000_000 + $urandom % 12_000_000);
        cfg.out_shift   = chance(70) ? '0 : OUT_SHIFT_W'($urandom);
      end
      CFG_EDGE: begin
        cfg.gate_start  = chance(50) ? '0 : '1;
        cfg.bin_shift   = chance(50) ? '0 : '1;
        cfg.range_scale = chance(30) ? '0 : (chance(50) ? '1 : RANGE_SCALE_W'(1));
        cfg.out_shift   = chance(50) ? '0 : '1;
      end
      default: cfg.range_scale = RANGE_SCALE_W'($urandom);
    endcase
    for (int ch = 0; ch < CHANNELS; ch++) begin
      case (mode)
        CFG_REAL:  cfg.chan[ch].range_offset = RANGE_OFFSET_W'(int'($urandom % 2000) - 1000);
        CFG_CLAMP: cfg.chan[ch].range_offset = chance(50) ? 16'h7FFF : 16'h8000;
        CFG_EDGE:  cfg.chan[ch].range_offset = chance(50) ? 16'h7FFF : 16'h8000;
        default:   cfg.chan[ch].range_offset = RANGE_OFFSET_W'($urandom);
      endcase
      cfg.chan[ch].az_offset = az_edges ? pick_azimuth() : AZ_W'($urandom);
      cfg.chan[ch].cos_el = pick_trig(mode);
      cfg.chan[ch].sin_el = (mode == CFG_REAL) ? TRIG_W'(int'($urandom % 8000) - 4000) :
          pick_trig(mode);
    end
  endtask

  function automatic logic [AZ_W-1:0] pick_azimuth();
    int unsigned edges[14] = '{
        0,
        1,
        1023,
        1024,
        1025,
        2047,
        2048,
        2049,
        3071,
        3072,
        3073,
        4094,
        4095,
        512
    };
    if (az_edges && chance(70)) return AZ_W'(edges[$urandom%14]);
    return AZ_W'($urandom);
  endfunction

  // Filtered values around a peak: p = f[b] - f[b-1] >= 1 and q = f[b] - f[b+1] >= 0
  function automatic ret_t make_return(int unsigned channel, int unsigned rank, int unsigned bin);
    ret_t r;
    longint peak, p, q;
    r = '0;
    r.channel = LANE_CH_W'(channel);
    r.rank = RETURNS_W'(rank);
    r.bin = BIN_W'(bin);
    r.count = chance(10) ? (chance(50) ? '0 : '1) : COUNT_W'($urandom);
    case (shape)
      SHAPE_SMALL: begin
        peak = 1 + $urandom % 64;
        p = 1 + $urandom % peak;
        q = $urandom % (peak + 1);
      end
      SHAPE_CORNER: begin
        peak = chance(50) ? FILT_MAX : 1 + longint'($urandom) % FILT_MAX;
        case ($urandom % 8)
          0: begin
            p = 1 + longint'($urandom) % peak;
            q = p;
          end
          1: begin
            p = 1 + longint'($urandom) % peak;
            q = 0;
          end
          2: begin
            p = peak;
            q = peak;
          end
          3: begin
            p = peak;
            q = 0;
          end
          4: begin
            p = 1;
            q = peak;
          end
          5: begin
            p = 1;
            q = 0;
          end
          6: begin
            p = peak;
            q = peak - 1;
          end
          7: begin
            // An exact division, p (129 - 2u) = q (2u - 1) for a chosen u
            longint quotient, a, b, g, k;
            quotient = 1 + $urandom % 64;
            a = 2 * quotient - 1;
            b = 129 - 2 * quotient;
            g = gcd(a, b);
            k = 1 + $urandom % 16;
            p = k * a / g;
            q = k * b / g;
            peak = ((p > q) ? p : q) + $urandom % 1000;
          end
          default: begin
            p = 1;
            q = 1;
          end
        endcase
      end
      default: begin
        peak = 1 + longint'($urandom) % FILT_MAX;
        p = 1 + longint'($urandom) % peak;
        q = longint'($urandom) % (peak + 1);
      end
    endcase
    r.f_peak = FILT_W'(peak);
    r.f_prev = FILT_W'(peak - p);
    r.f_next = FILT_W'(peak - q);
    return r;
  endfunction

  function automatic longint gcd(longint a, longint b);
    while (b != 0) begin
      longint rest;
      rest = a % b;
      a = b;
      b = rest;
    end
    return a;
  endfunction

  // Up to four returns a channel in ascending bin, ranks a permutation
  function automatic column_c make_column(int unsigned density_pct, bit empty_lanes);
    column_c col;
    col = new();
    col.meta.number = COLUMN_NUM_W'($urandom);
    col.meta.azimuth = pick_azimuth();
    col.meta.shots = SHOT_W'($urandom);
    col.meta.dropped = chance(10) ? '1 : DROP_W'($urandom % 4);
    col.meta.saturated = CHANNELS'($urandom);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      col.meta.total[ch] = chance(50) ? TOTAL_W'($urandom % 20000) : TOTAL_W'($urandom);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      bit lane_empty;
      lane_empty = empty_lanes && chance(30);
      for (int ch = 0; ch < LANE_CHANNELS; ch++) begin
        int unsigned n;
        int unsigned bin_list[$];
        int unsigned ranks[RETURNS];
        n = 0;
        for (int k = 0; k < RETURNS; k++) if (chance(density_pct)) n++;
        if (lane_empty) n = 0;
        // Draw distinct bins, the ends included, and sort them
        while (bin_list.size() < n) begin
          int unsigned bin;
          bit          fresh;
          bin   = chance(10) ? (chance(50) ? 0 : BINS - 1) : $urandom % BINS;
          fresh = 1'b1;
          foreach (bin_list[i]) if (bin_list[i] == bin) fresh = 1'b0;
          if (fresh) bin_list.push_back(bin);
        end
        for (int i = 0; i < bin_list.size(); i++) begin
          for (int j = i + 1; j < bin_list.size(); j++) begin
            if (bin_list[j] < bin_list[i]) begin
              int unsigned swap;
              swap = bin_list[i];
              bin_list[i] = bin_list[j];
              bin_list[j] = swap;
            end
          end
        end
        for (int k = 0; k < RETURNS; k++) ranks[k] = k;
        for (int k = RETURNS - 1; k > 0; k--) begin
          int unsigned j;
          int unsigned swap;
          j = $urandom % (k + 1);
          swap = ranks[k];
          ranks[k] = ranks[j];
          ranks[j] = swap;
        end
        foreach (bin_list[i]) col.rets[lane].push_back(make_return(ch, ranks[i], bin_list[i]));
      end
    end
    return col;
  endfunction

  task automatic add_columns(int unsigned count, int unsigned density_pct, bit empty_lanes);
    repeat (count) pending.push_back(make_column(density_pct, empty_lanes));
  endtask

  // Coordinate of a channel before saturation, for a range r
  function automatic longint coordinate(longint range, int ch, int axis, int az);
    longint hz;
    hz = (range * longint'($signed(cfg.chan[ch].cos_el))) >>> 15;
    case (axis)
      0: return (hz * sine_of((az + 1024) % 4096)) >>> (15 + cfg.out_shift);
      1: return (hz * sine_of(az)) >>> (15 + cfg.out_shift);
      default: return (range * longint'($signed(cfg.chan[ch].sin_el))) >>> (15 + cfg.out_shift);
    endcase
  endfunction

  // One return a channel aimed at a clamp or saturation boundary. With the scale at 2^22, no
  // gate, a shift of 2 and p = q (u = 32), the range is 256 b + 128 minus the channel offset.
  task automatic add_boundary_column();
    column_c col;
    longint rr_low[3] = '{-1, 0, 1};
    longint rr_high[3] = '{262142, 262143, 262144};
    longint coord_targets[4] = '{32767, 32768, -32768, -32769};
    make_cfg(CFG_RANDOM);
    cfg.gate_start = '0;
    cfg.bin_shift = 2'd2;
    cfg.range_scale = RANGE_SCALE_W'(1 << 22);
    cfg.out_shift = '0;
    col = make_column(0, 1'b0);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      int     role;
      int     bin;
      longint target;
      longint rr;
      ret_t   r;
      role = (ch % 8 < 5) ? ch % 8 : $urandom % 5;
      if (role == 0) begin
        bin = $urandom % 128;
        rr  = rr_low[$urandom%3];
      end else if (role == 1) begin
        bin = 896 + $urandom % 128;
        rr  = rr_high[$urandom%3];
      end else begin
        int az;
        target = coord_targets[$urandom%4];
        bin = $urandom % 256;
        az = (role == 2) ? ((target > 0) ? 0 : 2048) : ((target > 0) ? 1024 : 3072);
        cfg.chan[ch].az_offset = AZ_W'(az - int'(col.meta.azimuth));
        if (role == 2 || role == 3) cfg.chan[ch].cos_el = 16'h7FFF;
        if (role == 4) cfg.chan[ch].sin_el = (target > 0) ? 16'h7FFF : 16'h8000;
        rr = 32000;
        while (rr < 40000 && coordinate(rr, ch, role - 2, az) != target) rr++;
        if (rr == 40000) fail($sformatf("no range gives coordinate %0d", target));
      end
      cfg.chan[ch].range_offset = RANGE_OFFSET_W'(256 * bin + 128 - rr);
      r = make_return(ch % LANE_CHANNELS, 0, bin);
      r.f_next = r.f_prev;
      col.rets[ch/LANE_CHANNELS].push_back(r);
    end
    pending.push_back(col);
  endtask

  // Queue the column's returns and its expected records once ingest has handed over its metadata
  task automatic accept_column(column_c col);
    int unsigned points;
    points = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      ret_t mark;
      for (int i = 0; i < col.rets[lane].size(); i++) begin
        lane_q[lane].push_back(col.rets[lane][i]);
        lane_col_q[lane].push_back(column_seq);
        exp_lane[lane].push_back('{column_seq, ref_point(col.rets[lane][i], lane, col.meta)});
        points++;
      end
      mark = '0;
      mark.end_mark = 1'b1;
      mark.channel = LANE_CH_W'($urandom);
      mark.f_prev = FILT_W'($urandom);
      mark.f_peak = FILT_W'($urandom);
      mark.f_next = FILT_W'($urandom);
      lane_q[lane].push_back(mark);
      lane_col_q[lane].push_back(column_seq);
    end
    exp_col.push_back('{column_seq, ref_column(col.meta, points)});
    column_seq++;
  endtask

  task automatic clear_all();
    closing = 1'b0;
    pending.delete();
    exp_col.delete();
    for (int lane = 0; lane < LANES; lane++) begin
      lane_q[lane].delete();
      lane_col_q[lane].delete();
      exp_lane[lane].delete();
      skips[lane] = 0;
    end
  endtask

  function automatic bit outstanding();
    return pending.size() != 0 || exp_col.size() != 0;
  endfunction

  // ---------------------------------------------------------------- checks

  task automatic check_record();
    exp_rec_t expected;
    if (rec.column) begin
      columns_seen++;
      if (exp_col.size() == 0) begin
        fail($sformatf("unexpected column record: %s", describe(rec.data)));
        return;
      end
      expected = exp_col.pop_front();
      record_cycle[expected.column] = cycle;
      closing = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (exp_lane[lane].size() != 0 && exp_lane[lane][0].column == expected.column)
          fail($sformatf("column record ahead of a point of lane %0d", lane));
      end
      if (rec.data[127:126] != 2'd1) fail("column record with a point type");
      if (rec.data !== expected.data)
        fail($sformatf(
             "column record\n  got  %s\n  want %s", describe(rec.data), describe(expected.data)));
    end else begin
      int unsigned lane;
      points_seen++;
      lane = int'(rec.data[85:82]) / LANE_CHANNELS;
      if (exp_lane[lane].size() == 0) begin
        fail($sformatf("unexpected point record: %s", describe(rec.data)));
        return;
      end
      expected = exp_lane[lane].pop_front();
      if (exp_col.size() == 0 || exp_col[0].column != expected.column)
        fail("point record of a column whose record has left");
      if (rec.data !== expected.data)
        fail($sformatf(
             "point record of lane %0d\n  got  %s\n  want %s",
             lane,
             describe(
                 rec.data
             ),
             describe(
                 expected.data
             )
             ));
    end
  endtask

  // Round robin: an eligible lane is passed over at most three times in a row
  // Round robin over the returns that have waited since the previous cycle, which the unit
  // chooses from
  task automatic check_takes(logic [LANES-1:0] taken, logic [LANES-1:0] marks,
                             logic [LANES-1:0] held);
    logic [LANES-1:0] eligible;
    eligible = held & ret_valid & ~marks;
    if ((taken & marks) != '0 && (taken & marks) != '1)
      fail($sformatf("end marks taken from lanes %b only", taken & marks));
    if ((taken & marks) != '0 && (ret_valid & marks) != '1)
      fail("end marks taken before every lane showed one");
    if (!$onehot0(taken & ~marks)) fail($sformatf("returns taken from lanes %b at once", taken));
    if ((taken & ~marks) != '0) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (taken[lane] || !eligible[lane]) begin
          skips[lane] = 0;
        end else begin
          skips[lane]++;
          if (skips[lane] >= LANES)
            fail($sformatf("lane %0d passed over %0d times", lane, skips[lane]));
        end
      end
    end else if (eligible == '0) begin
      for (int lane = 0; lane < LANES; lane++) skips[lane] = 0;
    end
  endtask

  // ---------------------------------------------------------------- bench

  always @(posedge i_clk) begin
    logic [LANES-1:0] marks;
    logic [LANES-1:0] taken;
    logic [$bits(ret_t)-1:0] junk;
    logic [$bits(col_meta_t)-1:0] reset_bits;
    junk = {$urandom, $urandom, $urandom};
    cycle <= cycle + 1;

    if (!rst_n) begin
      // No return is taken and no record offered from the first reset edge on. The metadata
      // ready may be high, and the metadata offered is checked to leave nothing behind.
      if (cycle > 1 && in_reset) begin
        if (ret_ready != '0) fail("return ready in reset");
        if (rec_valid) fail("record valid in reset");
      end
      if (cycle > 1 && !in_reset && cnt.point) point_pulses++;
      if (!in_reset) clear_all();
      in_reset <= 1'b1;
      halted_q <= 1'b0;
      point_q <= 1'b0;
      held_q <= '0;
      reset_meta_valid <= chance(50);
      for (int k = 0; k < $bits(col_meta_t); k++) reset_bits[k] = 1'($urandom);
      reset_meta <= col_meta_t'(reset_bits);
      ret_valid <= '0;
      rec_ready <= 1'b0;
      halted <= 1'b0;
      meta_valid <= 1'b0;
      if (meta_in_reset && pending.size() != 0) begin
        meta_valid <= 1'b1;
        meta_in <= pending[0].meta;
      end
    end else begin
      in_reset <= 1'b0;
      if (in_reset && busy) fail("metadata offered in reset left the unit busy");

      // Handshakes of this cycle. The halt reaches the readies through a register.
      for (int lane = 0; lane < LANES; lane++) marks[lane] = ret_in[lane].end_mark;
      taken = ret_valid & ret_ready;
      if (halted_q && ret_ready != '0) fail("return taken while the registered halt is high");
      halted_q <= halted;

      // A halt lets out at most the two buffered records and the one that moves in its first cycle
      if (!halted) halt_records <= 0;
      else if (rec_valid && rec_ready) begin
        halt_records <= halt_records + 1;
        if (halt_records >= 3) fail("records keep leaving while halted");
      end
      check_takes(taken, marks, held_q);
      held_q <= stop ? '0 : ret_valid & ~taken;

      // The point pulse follows the writer's handshake by one cycle
      if (cnt.point !== point_q) fail("point pulse mismatch");
      point_q <= rec_valid && rec_ready && !rec.column;
      if ({cnt.evt_taken, cnt.evt_gated, cnt.evt_lost, cnt.shot, cnt.column, cnt.dropped,
           cnt.sat_channels, cnt.ring_wait} != '0)
        fail("counter pulse of another unit");
      if (cnt.point) point_pulses++;
      if (exp_col.size() != 0 && !busy) fail("not busy with a column held");
      if (stop_seen && cycle == stop_cycle + 1 && busy) fail("busy after a stop");

      if (rec_valid && rec_ready) begin
        check_record();
        idle_cycles <= 0;
      end else if (outstanding()) begin
        idle_cycles <= idle_cycles + 1;
        if (idle_cycles > STALL_LIMIT) begin
          fail($sformatf("watchdog, no record for %0d cycles", STALL_LIMIT));
          $finish;
        end
      end else begin
        idle_cycles <= 0;
      end

      for (int lane = 0; lane < LANES; lane++) begin
        if (taken[lane]) begin
          int unsigned column;
          column = lane_col_q[lane][0];
          if (!marks[lane]) begin
            if (!first_take.exists(column)) first_take[column] = cycle;
            last_take[column] = cycle;
            takes[column] = takes.exists(column) ? takes[column] + 1 : 1;
          end else if (lane == 0) begin
            end_take[column] = cycle;
            closing = 1'b1;
          end
          void'(lane_q[lane].pop_front());
          void'(lane_col_q[lane].pop_front());
        end
      end

      // One return a cycle while a lane has offered one since the previous cycle, except while a
      // column record is on its way
      if (taken == '0 && check_rate && (held_q & ret_valid & ~marks) != '0 && !closing) begin
        fail("no return taken while a lane has offered one since the previous cycle");
      end
      if (meta_valid && meta_ready) begin
        if (pending.size() == 0) fail("metadata taken with no column pending");
        else accept_column(pending.pop_front());
      end

      if (stop) begin
        clear_all();
        stop_seen  <= 1'b1;
        stop_cycle <= cycle;
      end

      // Drive the lanes, holding a return until it is taken
      for (int lane = 0; lane < LANES; lane++) begin
        if (stop) begin
          ret_valid[lane] <= 1'b0;
        end else if (!ret_valid[lane] || taken[lane]) begin
          if (lane_q[lane].size() != 0 && chance(lane_pct[lane])) begin
            ret_valid[lane] <= 1'b1;
            ret_in[lane] <= lane_q[lane][0];
          end else begin
            ret_valid[lane] <= 1'b0;
            ret_in[lane] <= junk;
          end
        end
      end

      // Drive the metadata
      if (stop) begin
        meta_valid <= 1'b0;
      end else if (!meta_valid || meta_ready) begin
        if (pending.size() != 0 && !(meta_valid && meta_ready && pending.size() == 0) && chance(
                meta_pct
            )) begin
          meta_valid <= 1'b1;
          meta_in <= pending[0].meta;
        end else begin
          meta_valid <= 1'b0;
        end
      end

      // Writer and halt
      rec_ready <= chance(rec_pct);
      if (halted) halted <= !chance(30);
      else halted <= chance(halt_pct);
    end
  end

  // ---------------------------------------------------------------- phases

  task automatic set_knobs(int unsigned meta, int unsigned lane0, int unsigned lane1,
                           int unsigned lane2, int unsigned lane3, int unsigned writer,
                           int unsigned halt);
    meta_pct = meta;
    lane_pct = '{lane0, lane1, lane2, lane3};
    rec_pct  = writer;
    halt_pct = halt;
  endtask

  // Wait until every column has left and the unit is idle
  task automatic drain(string name);
    int unsigned start;
    start = cycle;
    while (outstanding() || busy) begin
      @(posedge i_clk);
      if (cycle - start > RUN_LIMIT) begin
        fail($sformatf("watchdog, phase %s not drained", name));
        $finish;
      end
    end
    @(posedge i_clk);
    $display("tb_lhr_range: %s done at cycle %0d, %0d points and %0d columns so far", name, cycle,
             points_seen, columns_seen);
  endtask

  task automatic run_phase(string name, int unsigned mode, int unsigned groups,
                           int unsigned columns, int unsigned density_pct, bit empty_lanes);
    for (int group = 0; group < groups; group++) begin
      make_cfg(mode);
      add_columns(columns, density_pct, empty_lanes);
      drain(name);
    end
  endtask

  task automatic reset_unit(int unsigned cycles);
    @(negedge i_clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge i_clk);
    rst_n = 1'b1;
  endtask

  // Check the rate: within a column at most two cycles a return from first to last, which a
  // lane served alone needs because its next return is known one cycle after the take
  task automatic check_column_rates(int unsigned first, int unsigned last);
    int latency;
    int gap;
    latency = 0;
    gap = 0;
    for (int unsigned column = first; column < last; column++) begin
      if (record_cycle[column] - end_take[column] > latency)
        latency = record_cycle[column] - end_take[column];
      if (column + 1 < last && first_take[column+1] - end_take[column] > gap)
        gap = first_take[column+1] - end_take[column];
    end
    $display("tb_lhr_range: column record %0d cycles after its end marks, next column %0d cycles",
             latency, gap);
    if (latency > RECORD_LATENCY_MAX)
      fail($sformatf("column record later than %0d cycles", RECORD_LATENCY_MAX));
    for (int unsigned column = first; column < last; column++) begin
      if (!takes.exists(column)) continue;
      if (last_take[column] - first_take[column] + 1 > 2 * takes[column] - 1)
        fail($sformatf(
             "column %0d took %0d returns over %0d cycles",
             column,
             takes[column],
             last_take[column] - first_take[column] + 1
             ));
      else rate_columns++;
    end
  endtask

  initial begin
    int unsigned first;
    build_sine();
    make_cfg(CFG_REAL);
    meta_in = '0;
    ret_in  = '0;

    // Table against its definition
    for (int k = 0; k < SINE_ENTRIES; k++) begin
      if (longint'(SINE_TABLE[k]) != sin_ref[k])
        fail($sformatf("sine table entry %0d is %0d, want %0d", k, SINE_TABLE[k], sin_ref[k]));
    end
    $display("tb_lhr_range: sine table of %0d entries checked", SINE_ENTRIES);

    reset_unit(6);

    // Full rate with every lane busy and the writer always ready
    set_knobs(100, 100, 100, 100, 100, 100, 0);
    check_rate = 1'b1;
    first = column_seq;
    run_phase("rate", CFG_REAL, 1, 8, 100, 1'b0);
    check_rate = 1'b0;
    check_column_rates(first, column_seq);

    // Random returns, gaps, backpressure and halts
    set_knobs(60, 70, 40, 90, 20, 60, 3);
    shape = SHAPE_RANDOM;
    run_phase("random", CFG_RANDOM, 4, 12, 60, 1'b0);
    run_phase("real", CFG_REAL, 3, 12, 60, 1'b1);

    // Corner values of p and q, small filtered values
    shape = SHAPE_CORNER;
    set_knobs(80, 90, 90, 90, 90, 80, 2);
    run_phase("corners", CFG_RANDOM, 3, 10, 80, 1'b0);
    shape = SHAPE_SMALL;
    run_phase("small", CFG_REAL, 2, 10, 80, 1'b0);

    // Clamps of range and coordinates
    shape = SHAPE_RANDOM;
    run_phase("clamp", CFG_CLAMP, 4, 8, 80, 1'b0);
    shape = SHAPE_CORNER;
    run_phase("edge", CFG_EDGE, 4, 6, 80, 1'b0);

    // Range and coordinates at their clamp and saturation boundaries
    shape = SHAPE_RANDOM;
    for (int trial = 0; trial < 12; trial++) begin
      add_boundary_column();
      drain("boundary");
    end

    // Every quadrant and its edges
    shape = SHAPE_RANDOM;
    az_edges = 1'b1;
    run_phase("quadrant", CFG_REAL, 4, 10, 80, 1'b0);
    run_phase("quad_rand", CFG_RANDOM, 2, 10, 80, 1'b0);
    az_edges = 1'b0;

    // Lanes finishing in different orders, empty lanes and empty columns
    for (int order = 0; order < LANES; order++) begin
      int unsigned pct[LANES];
      for (int lane = 0; lane < LANES; lane++) pct[lane] = (lane == order) ? 5 : 30 + 20 * lane;
      set_knobs(100, pct[0], pct[1], pct[2], pct[3], 90, 0);
      run_phase("lanes", CFG_RANDOM, 1, 8, 50, 1'b1);
    end
    set_knobs(100, 100, 50, 100, 10, 100, 0);
    run_phase("empty", CFG_REAL, 1, 6, 0, 1'b0);
    run_phase("sparse", CFG_REAL, 1, 12, 5, 1'b1);

    // Heavy backpressure and halts
    set_knobs(100, 100, 100, 100, 100, 8, 10);
    run_phase("stall", CFG_RANDOM, 2, 6, 90, 1'b0);

    // Stop in mid-traffic, then a clean run
    for (int trial = 0; trial < 3; trial++) begin
      set_knobs(100, 80, 80, 80, 80, 40, 2);
      make_cfg(CFG_RANDOM);
      add_columns(6, 80, 1'b0);
      repeat (30 + $urandom % 400) @(posedge i_clk);
      @(negedge i_clk);
      stop = 1'b1;
      @(negedge i_clk);
      stop = 1'b0;
      drain("stop");
      run_phase("after_stop", CFG_RANDOM, 1, 4, 60, 1'b0);
    end

    // Reset in mid-traffic, with metadata offered in the first cycle after it
    for (int trial = 0; trial < 2; trial++) begin
      set_knobs(100, 80, 80, 80, 80, 50, 2);
      make_cfg(CFG_RANDOM);
      add_columns(6, 80, 1'b0);
      repeat (30 + $urandom % 400) @(posedge i_clk);
      @(negedge i_clk);
      rst_n = 1'b0;
      repeat (3) @(negedge i_clk);
      add_columns(3, 70, 1'b0);
      meta_in_reset = 1'b1;
      @(negedge i_clk);
      rst_n = 1'b1;
      #0.1;
      if (!(meta_valid && meta_ready)) fail("metadata not taken in the first cycle after reset");
      @(posedge i_clk);
      meta_in_reset = 1'b0;
      drain("reset");
    end

    if (point_pulses != points_seen)
      fail($sformatf("%0d point pulses for %0d point records", point_pulses, points_seen));
    if (rate_columns == 0) fail("rate check saw no column");
    $display("tb_lhr_range: %0d point records, %0d column records, %0d columns at full rate",
             points_seen, columns_seen, rate_columns);
    if (errors != 0) $error("tb_lhr_range: FAILED with %0d errors", errors);
    else $display("tb_lhr_range: PASSED");
    $finish;
  end

  // Cycle watchdog for the whole run
  initial begin
    #(2 * RUN_LIMIT);
    fail($sformatf("watchdog, run not finished after %0d cycles", RUN_LIMIT));
    $finish;
  end

endmodule
