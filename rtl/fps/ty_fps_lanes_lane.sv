// Tychy-FPS distance lane

module ty_fps_lanes_lane
  import ty_fps_pkg::*;
(
    input logic i_clk,

    input point_t              i_point,
    input logic   [DIST_W-1:0] i_distance,
    input logic                i_taken,
    input point_t              i_sample,
    input logic                i_newest,

    output fps_entry_t o_entry
);

  localparam int unsigned DIFF_W = COORD_W + 1;
  localparam int unsigned SQUARE_W = 2 * COORD_W;
  localparam int unsigned CHECK_W = DIST_W + 1;

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [SQUARE_W-1:0] square_t;

  // Stage 1: differences
  diff_t                 diff_x_r;
  diff_t                 diff_y_r;
  diff_t                 diff_z_r;
  point_t                point_1_r;
  logic    [ DIST_W-1:0] distance_1_r;
  logic                  taken_1_r;

  // Stage 2: squares
  square_t               square_x_r;
  square_t               square_y_r;
  square_t               square_z_r;
  point_t                point_2_r;
  logic    [ DIST_W-1:0] distance_2_r;
  logic                  taken_2_r;

  // Stage 3: sum and its order against the stored distance
  logic    [ DIST_W-1:0] sum;
  logic    [CHECK_W-1:0] check;
  logic    [ DIST_W-1:0] sum_3_r;
  logic                  keep_3_r;
  point_t                point_3_r;
  logic    [ DIST_W-1:0] distance_3_r;
  logic                  taken_3_r;

  // Subtract the newest sample and mark its own entry taken
  always_ff @(posedge i_clk) begin
    diff_x_r     <= DIFF_W'($signed(i_point.x)) - DIFF_W'($signed(i_sample.x));
    diff_y_r     <= DIFF_W'($signed(i_point.y)) - DIFF_W'($signed(i_sample.y));
    diff_z_r     <= DIFF_W'($signed(i_point.z)) - DIFF_W'($signed(i_sample.z));
    point_1_r    <= i_point;
    distance_1_r <= i_distance;
    taken_1_r    <= i_taken || i_newest;
  end

  // Square each difference; 65,535 squared still fits the unsigned square
  always_ff @(posedge i_clk) begin
    square_x_r   <= SQUARE_W'(diff_x_r * diff_x_r);
    square_y_r   <= SQUARE_W'(diff_y_r * diff_y_r);
    square_z_r   <= SQUARE_W'(diff_z_r * diff_z_r);
    point_2_r    <= point_1_r;
    distance_2_r <= distance_1_r;
    taken_2_r    <= taken_1_r;
  end

  // Sum the squares, and compare with the stored distance in the same carry chain rather than
  // after the sum, to keep one wide add in the stage
  assign sum = DIST_W'(square_x_r) + DIST_W'(square_y_r) + DIST_W'(square_z_r);
  assign check = CHECK_W'(distance_2_r) - CHECK_W'(square_x_r) - CHECK_W'(square_y_r) -
      CHECK_W'(square_z_r);

  always_ff @(posedge i_clk) begin
    sum_3_r      <= sum;
    keep_3_r     <= check[CHECK_W-1];
    point_3_r    <= point_2_r;
    distance_3_r <= distance_2_r;
    taken_3_r    <= taken_2_r;
  end

  // Keep the smaller distance
  always_comb begin
    o_entry          = '0;
    o_entry.point    = point_3_r;
    o_entry.distance = keep_3_r ? distance_3_r : sum_3_r;
    o_entry.taken    = taken_3_r;
  end

endmodule
