// Stage hand-over counts

class mvr_tb_stage_count;
  static longint unsigned render_busy;
  static longint unsigned warp_busy;
  static longint unsigned render_held;
  static longint unsigned render_held_next;
  static longint unsigned render_blocked;
endclass
