// Tychy-LHR sensor model

// verilator coverage_off
module tb_lhr_sensor #(
  parameter int unsigned DATA_W = 68
) (
  input  logic              i_clk,
  input  logic              i_rst_n,
  input  logic              i_ready,
  output logic              o_valid,
  output logic [1:0]        o_kind,
  output logic [DATA_W-1:0] o_data
);

  import tb_lhr_pkg::*;
  import tb_text_pkg::*;

  typedef struct {
    int unsigned       gap;
    logic [1:0]        kind;
    logic [DATA_W-1:0] data;
  } beat_t;

  localparam int unsigned MAX_RUNS = 8;

  beat_t       beats[MAX_RUNS][$];
  int unsigned run;
  int unsigned next;
  int unsigned wait_left;
  bit          reset_seen;

  initial begin
    string dir;
    o_valid = 1'b0;
    o_kind = '0;
    o_data = '0;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    @(posedge i_clk);
    load(dir);
  end

  // Read every run's beat file, one beat a line: GAP KIND DATA
  function automatic void load(string dir);
    for (int r = 0; r < MAX_RUNS; r++) begin
      int fd;
      int line_no;
      string line;
      string words[$];
      fd = $fopen($sformatf("%s/beats_%0d.txt", dir, r), "r");
      if (fd == 0) break;
      line_no = 0;
      while ($fgets(line, fd) != 0) begin
        longint unsigned gap;
        longint unsigned kind;
        logic [79:0] data;
        beat_t beat;
        line_no++;
        split_words(line, words);
        if (words.size() == 0) continue;
        if (words.size() != 3 || !parse_num(words[0], gap) || !parse_num(words[1], kind)
            || kind > 3 || !parse_hex(words[2], data) || data >> DATA_W != 0) begin
          $fclose(fd);
          fail($sformatf("beats_%0d.txt line %0d: not GAP KIND DATA", r, line_no));
          return;
        end
        beat.gap = int'(gap);
        beat.kind = kind[1:0];
        beat.data = data[DATA_W-1:0];
        beats[r].push_back(beat);
      end
      $fclose(fd);
      beat_runs = r + 1;
      log_line($sformatf("SENSOR run %0d: %0d beats", r, beats[r].size()));
    end
  endfunction

  // Ready is high in every cycle out of reset and low in reset
  always @(posedge i_clk) begin
    if (i_rst_n) reset_seen <= 1'b1;
    if (reset_seen && i_ready !== i_rst_n) begin
      fail($sformatf("sensor: o_evt_ready is %b with reset %b", i_ready, i_rst_n));
    end
  end

  // Play the requested run, each beat after its gap
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      if (sensor_busy) event_line($sformatf("sensor_abort %0d %0d %0d", run, next, cycle));
      sensor_busy = 1'b0;
      sensor_request = -1;
      o_valid <= 1'b0;
    end else if (!sensor_busy && sensor_request >= 0) begin
      run = sensor_request;
      sensor_request = -1;
      if (run >= beat_runs) begin
        fail($sformatf("sensor: no beat file for run %0d", run));
      end else begin
        sensor_busy = 1'b1;
        sensor_columns = 0;
        next = 0;
        wait_left = beats[run].size() != 0 ? beats[run][0].gap : 0;
        event_line($sformatf("sensor_start %0d %0d", run, cycle + 1));
      end
    end
    if (i_rst_n && sensor_busy) begin
      if (next >= beats[run].size()) begin
        o_valid <= 1'b0;
        sensor_busy = 1'b0;
        event_line($sformatf("sensor_end %0d %0d", run, cycle + 1));
      end else if (wait_left != 0) begin
        o_valid <= 1'b0;
        wait_left--;
      end else begin
        o_valid <= 1'b1;
        o_kind <= beats[run][next].kind;
        o_data <= beats[run][next].data;
        if (beats[run][next].kind == 2'd2) sensor_columns++;
        next++;
        if (next < beats[run].size()) wait_left = beats[run][next].gap;
      end
    end else if (i_rst_n) begin
      o_valid <= 1'b0;
    end
  end

endmodule
