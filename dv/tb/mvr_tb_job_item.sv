// Random render job

class mvr_tb_job_item;
  typedef enum int {
    VIEW_AXIS,
    VIEW_DIAGONAL,
    VIEW_OBLIQUE
  } view_e;

  // Faults for each reject status, in the order of the checks
  typedef enum int {
    REJ_NONE,
    REJ_DESC_ERR,
    REJ_RESERVED,
    REJ_FORMAT,
    REJ_SS,
    REJ_DIMS,
    REJ_ALIGN,
    REJ_RANGE,
    REJ_VIEW,
    REJ_FIT,
    REJ_IMG_DIMS,
    REJ_IMG_FIT,
    REJ_IMG_RANGE,
    REJ_OVERLAP
  } reject_e;

  // Limits the test sets before a draw
  int unsigned max_dim = 512;
  int unsigned dim_limit = 24;
  int unsigned depth_limit = 16;
  bit super_allowed = 0;

  // The previous draw's view, which the next one turns away from
  int previous_axis = -1;
  bit previous_back;

  rand bit [1:0] format;
  rand bit [1:0] mode;
  rand bit [1:0] ss_log2;
  rand view_e view;
  rand int view_axis;
  rand bit back;
  rand int yaw;
  rand int pitch;
  rand bit flip;
  rand int unsigned nx;
  rand int unsigned ny;
  rand int unsigned nz;
  rand bit supervolume;
  rand int super_axis;
  rand int phantom;
  rand bit [1:0] crop;
  rand bit crop_everything;
  rand bit [1:0] cut;
  rand bit [7:0] lut_set;
  rand bit reload;
  rand bit skip_en;
  rand bit term_skip;
  rand bit broken;
  rand reject_e reject;

  constraint c_kind {
    format inside {FMT_U8, FMT_U12, FMT_U16};
    mode inside {MODE_COMPOSITE, MODE_MIP, MODE_MINIP};
    ss_log2 inside {[0 : 2]};
    phantom inside {[0 : 3]};
  }

  constraint c_view {
    view dist {
      VIEW_AXIS := 1,
      VIEW_DIAGONAL := 1,
      VIEW_OBLIQUE := 2
    };
    view_axis inside {[0 : 2]};
    yaw inside {[0 : 359]};
    pitch inside {[-60 : 60]};
  }

  // Turn the base plane to another axis or direction from one job to the next
  constraint c_flip {
    flip dist {
      1 := 3,
      0 := 1
    };
    (flip && previous_axis >= 0 && view != VIEW_OBLIQUE) ->
    (view_axis != previous_axis || back != previous_back);
  }

  // One voxel, thin and odd sizes next to sizes on the brick grid
  constraint c_dims {
    super_axis inside {[0 : 2]};
    if (!supervolume) {
      nx dist {
        1 := 1,
        [2 : 3] :/ 1,
        [4 : dim_limit] :/ 4
      };
      ny dist {
        1 := 1,
        [2 : 3] :/ 1,
        [4 : dim_limit] :/ 4
      };
      nz dist {
        1 := 1,
        [2 : 3] :/ 1,
        [4 : depth_limit] :/ 4
      };
    } else {
      nx inside {[5 : 16]};
      ny inside {[5 : 16]};
      nz inside {[5 : 16]};
    }
  }

  // Supervolumes only where MAX_DIM is small enough to tile a short job
  constraint c_super {
    supervolume dist {
      0 := 3,
      1 := 1
    };
    !super_allowed -> !supervolume;
    supervolume -> !broken;
  }

  constraint c_clip {
    crop dist {
      0 := 3,
      CROP_INSIDE := 1,
      CROP_OUTSIDE := 1
    };
    crop_everything dist {
      0 := 3,
      1 := 1
    };
    cut dist {
      0 := 3,
      CUT_BETWEEN := 1,
      CUT_OUTSIDE := 1
    };
  }

  constraint c_lut {
    lut_set inside {[1 : 4]};
    reload dist {
      0 := 5,
      1 := 1
    };
  }

  constraint c_skip {
    skip_en dist {
      0 := 2,
      1 := 1
    };
    term_skip dist {
      0 := 3,
      1 := 1
    };
    term_skip -> mode == MODE_COMPOSITE;
  }

  // About one job in five is broken, each reject status alike
  constraint c_reject {
    broken dist {
      0 := 4,
      1 := 1
    };
    broken -> reject inside {[REJ_DESC_ERR : REJ_OVERLAP]};
    !broken -> reject == REJ_NONE;
  }

  // The long axis of a supervolume crosses one or two tile seams, off the brick grid
  function void post_randomize();
    int unsigned long_size;
    if (!supervolume) return;
    long_size = max_dim + 1 + $urandom_range(max_dim + 8, 0);
    if (long_size % 4 == 0) long_size++;
    case (super_axis)
      0: nx = long_size;
      1: ny = long_size;
      default: nz = long_size;
    endcase
  endfunction

  function void note_view();
    previous_axis = view_axis;
    previous_back = back;
  endfunction

  function string describe();
    string views  [3] = '{"axis", "45 degrees", "oblique"};
    string modes  [3] = '{"composite", "MIP", "MinIP"};
    string formats[3] = '{"u8", "u12", "u16"};
    return $sformatf(
        "%0dx%0dx%0d %s %s SS %0d, %s view (axis %0d%s, yaw %0d, pitch %0d), crop %0d%s, cut %0d, set %0d%s%s%s%s%s",
        nx,
        ny,
        nz,
        formats[format],
        modes[mode],
        1 << ss_log2,
        views[view],
        view_axis,
        back ? " back" : "",
        yaw,
        pitch,
        crop,
        crop_everything ? " empty" : "",
        cut,
        lut_set,
        reload ? " reload" : "",
        skip_en ? " skip" : "",
        term_skip ? " term_skip" : "",
        supervolume ? " supervolume" : "",
        (reject != REJ_NONE) ? {" ", reject.name()} : ""
    );
  endfunction
endclass
