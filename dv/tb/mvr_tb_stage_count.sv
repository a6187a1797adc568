// Stage hand-over counts

class mvr_tb_stage_count;
  static longint unsigned render_busy;
  static longint unsigned warp_busy;
  static longint unsigned render_held;
  static longint unsigned render_held_next;
  static longint unsigned render_blocked;

  // A stray voxel beat for the render stage's exit cycle: a test arms it, the frontend probe
  // sends it on exit_port and counts the exits that carried a stray beat
  static mvr_tb_axi_sub exit_port;
  static bit exit_armed;
  static int unsigned exit_sent;
  static int unsigned exit_hits;
  static longint unsigned exit_cycle;
endclass
