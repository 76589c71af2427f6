// Rate testbench helpers

// Level group fields of the generators, numbered as in tb_gve_rate_groups.h
localparam int G_TAG = 0;
localparam int G_COMP = 1;
localparam int G_CODED_SIZE = 2;
localparam int G_EMPTY = 3;
localparam int G_FIRST = 4;
localparam int G_LAST = 5;
localparam int G_GROUP = 6;
localparam int G_LAST_X = 7;
localparam int G_LAST_Y = 8;
localparam int G_LEVELS = 9;

// Fill a beat with noise, so that only the fields of its kind carry values
function automatic syntax_beat_t noise_beat();
  logic [10*32-1:0] noise;
  for (int i = 0; i < 10; i++) noise[i*32+:32] = $urandom;
  return syntax_beat_t'(noise[$bits(syntax_beat_t)-1:0]);
endfunction

// Build a level group from its generator fields
function automatic level_group_t group_from_fields(input int field[32]);
  level_group_t group;
  group.tag = tag_t'(field[G_TAG]);
  group.comp = comp_e'(field[G_COMP]);
  group.coded_size = tb_size_e'(field[G_CODED_SIZE]);
  group.empty = field[G_EMPTY][0];
  group.first = field[G_FIRST][0];
  group.last = field[G_LAST][0];
  group.group = GROUP_IDX_W'(field[G_GROUP]);
  group.last_x = 4'(field[G_LAST_X]);
  group.last_y = 4'(field[G_LAST_Y]);
  for (int n = 0; n < GROUP_SIZE; n++) group.levels[n] = LEVEL_W'(field[G_LEVELS+n]);
  return group;
endfunction

// Reset the design for a few cycles, or flush it for one
task automatic reset_or_flush(input logic reset);
  if (reset) begin
    rst_n = 1'b0;
    repeat ($urandom_range(1, 4)) @(negedge clk);
    rst_n = 1'b1;
  end else begin
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
  end
endtask
