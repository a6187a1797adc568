// Bus response policies

// Timing of one AXI subordinate
class mvr_tb_axi_policy;
  rand int latency_min;
  rand int latency_span;
  rand int ready_pct;
  rand int aw_ready_pct;
  rand int valid_pct;
  rand bit reorder;
  rand int interleave_pct;
  rand int early_w_beats;
  rand int b_delay_max;
  rand int bank_busy;

  constraint c_latency {
    latency_min dist {
      [1 :  4] :/ 3,
      [5 : 40] :/ 2
    };
    latency_span dist {
      0 := 1,
      [1 : 20] :/ 3,
      [21 : 80] :/ 2
    };
  }

  // Ready and valid chances in percent, full speed among them
  constraint c_handshake {
    ready_pct dist {
      100 := 2,
      [60 : 99] :/ 5,
      [25 : 59] :/ 2
    };
    aw_ready_pct dist {
      100 := 1,
      [40 : 99] :/ 3,
      [10 : 39] :/ 2
    };
    valid_pct dist {
      100 := 2,
      [60 : 99] :/ 5,
      [40 : 59] :/ 1
    };
  }

  // Interleaving needs bursts that may leave their order
  constraint c_order {
    reorder dist {
      1 := 5,
      0 := 1
    };
    interleave_pct dist {
      0 := 1,
      [10 : 50] :/ 3,
      [51 : 90] :/ 2
    };
    !reorder -> interleave_pct == 0;
  }

  constraint c_write {
    early_w_beats dist {
      0 := 1,
      [1 : 8] :/ 3,
      [9 : 32] :/ 2
    };
    b_delay_max dist {
      0 := 2,
      [1 : 60] :/ 2,
      [61 : 250] :/ 1
    };
    bank_busy inside {[0 : 8]};
  }

  function void apply(mvr_tb_axi_sub sub);
    sub.fixed_latency = -1;
    sub.latency_min = latency_min;
    sub.latency_max = latency_min + latency_span;
    sub.ready_pct = ready_pct;
    sub.aw_ready_pct = aw_ready_pct;
    sub.valid_pct = valid_pct;
    sub.reorder = reorder;
    sub.interleave_pct = interleave_pct;
    sub.early_w_beats = sub.write_allowed ? early_w_beats : 0;
    sub.b_delay_max = b_delay_max;
    sub.bank_busy = bank_busy;
  endfunction

  function string describe();
    return $sformatf(
        "latency %0d..%0d, ready %0d%%, aw_ready %0d%%, valid %0d%%, reorder %0d, interleave %0d%%, early beats %0d, b delay %0d, bank busy %0d",
        latency_min,
        latency_min + latency_span,
        ready_pct,
        aw_ready_pct,
        valid_pct,
        reorder,
        interleave_pct,
        early_w_beats,
        b_delay_max,
        bank_busy
    );
  endfunction
endclass

// Pacing of the APB host
class mvr_tb_apb_policy;
  rand int idle_max;

  constraint c_idle {
    idle_max dist {
      0 := 2,
      [1 : 4] :/ 2,
      [5 : 20] :/ 1
    };
  }

  function void apply(mvr_tb_apb_host host);
    host.idle_max = idle_max;
  endfunction
endclass

// Error responses planted for one batch of jobs
class mvr_tb_axi_error;
  typedef enum int {
    ERR_NONE,
    ERR_VOXEL,
    ERR_LUT
  } target_e;

  rand target_e target;
  rand bit [1:0] resp;
  rand bit whole_burst;
  rand bit abort_policy;

  constraint c_target {
    target dist {
      ERR_NONE  := 5,
      ERR_VOXEL := 3,
      ERR_LUT   := 1
    };
  }
  constraint c_resp {
    resp dist {
      AXI_RESP_SLVERR := 3,
      AXI_RESP_DECERR := 1
    };
    whole_burst dist {
      0 := 2,
      1 := 1
    };
  }

  // The abort policy is kept to voxel errors, whose aborts leave the LUT banks alone
  constraint c_abort {
    abort_policy dist {
      0 := 3,
      1 := 1
    };
    target != ERR_VOXEL -> !abort_policy;
  }
endclass

// Events of one batch of jobs
class mvr_tb_batch_plan;
  rand int jobs;
  rand bit new_timing;
  rand bit lut_edit;
  rand int lut_edit_set;
  rand bit host_abort;
  rand int abort_delay;
  rand bit reset;
  rand int reset_delay;
  rand int flips;
  rand int flip_gap;

  constraint c_jobs {jobs inside {[2 : 5]};}
  constraint c_timing {
    new_timing dist {
      1 := 1,
      0 := 1
    };
  }
  constraint c_lut {
    lut_edit dist {
      0 := 3,
      1 := 1
    };
    lut_edit_set inside {[1 : 4]};
  }

  // Aborts and resets land early in the batch, while its first jobs still render
  constraint c_abort {
    host_abort dist {
      0 := 4,
      1 := 1
    };
    abort_delay inside {[300 : 6000]};
    reset dist {
      0 := 7,
      1 := 1
    };
    reset_delay inside {[100 : 8000]};
    host_abort -> !reset;
  }

  constraint c_flips {
    flips dist {
      0 := 2,
      [1 : 3] :/ 1
    };
    flip_gap inside {[50 : 2000]};
  }
endclass
