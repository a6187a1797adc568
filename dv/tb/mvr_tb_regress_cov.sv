// Regression coverage of rendered jobs and record status

class mvr_tb_regress_cov;
  string mode_names[3] = '{"composite", "mip", "minip"};
  string format_names[3] = '{"u8", "u12", "u16"};
  string axis_names[3] = '{"x", "y", "z"};
  string direction_names[2] = '{"forward", "reversed"};
  string ss_names[3] = '{"ss1", "ss2", "ss4"};

  // Hits of every bin, counted here so that the report does not depend on the simulator
  int hits[string];
  string bin_names[$];
  string status_bins[$];

  // Cross and values of every cross bin, in the order of bin_names
  int bin_cross[$];
  int bin_value[$][3];

  covergroup render_cg with function sample (
      bit [1:0] mode, bit [1:0] format, int major, bit dir_neg, bit [1:0] ss_log2
  );
    cp_mode: coverpoint mode {
      bins composite = {MODE_COMPOSITE}; bins mip = {MODE_MIP}; bins minip = {MODE_MINIP};
    }
    cp_format: coverpoint format {bins u8 = {FMT_U8}; bins u12 = {FMT_U12}; bins u16 = {FMT_U16};}
    cp_major: coverpoint major {bins x = {0}; bins y = {1}; bins z = {2};}
    cp_direction: coverpoint dir_neg {bins forward = {0}; bins reversed = {1};}
    cp_ss: coverpoint ss_log2 {bins ss1 = {0}; bins ss2 = {1}; bins ss4 = {2};}
    x_mode_format_ss: cross cp_mode, cp_format, cp_ss;
    x_major_direction_ss: cross cp_major, cp_direction, cp_ss;
    x_mode_major_direction: cross cp_mode, cp_major, cp_direction;
  endgroup

  covergroup status_cg with function sample (bit [7:0] status);
    cp_status: coverpoint status {
      bins ok = {ST_OK};
      bins error = {ST_ERROR};
      bins aborted = {ST_ABORTED};
      bins watchdog = {ST_WATCHDOG};
      bins integrity = {ST_INTEGRITY};
      bins rej_dims = {ST_REJ_DIMS};
      bins rej_format = {ST_REJ_FORMAT};
      bins rej_ss = {ST_REJ_SS};
      bins rej_align = {ST_REJ_ALIGN};
      bins rej_range = {ST_REJ_RANGE};
      bins rej_view = {ST_REJ_VIEW};
      bins rej_fit = {ST_REJ_FIT};
      bins rej_reserved = {ST_REJ_RESERVED};
      bins rej_desc_err = {ST_REJ_DESC_ERR};
      bins rej_overlap = {8'h19};
    }
  endgroup

  function new();
    render_cg = new();
    status_cg = new();

    // List every bin, so that the report also names the bins never hit
    foreach (mode_names[m])
      foreach (format_names[f])
        foreach (ss_names[s])
          add_cross_bin({"mode_format_ss.", mode_names[m], ".", format_names[f], ".", ss_names[s]},
                        1, m, f, s);
    foreach (axis_names[a])
      foreach (direction_names[d])
        foreach (ss_names[s])
          add_cross_bin(
              {"major_direction_ss.", axis_names[a], ".", direction_names[d], ".", ss_names[s]}, 2,
              a, d, s);
    foreach (mode_names[m])
      foreach (axis_names[a])
        foreach (direction_names[d])
          add_cross_bin(
              {"mode_major_direction.", mode_names[m], ".", axis_names[a], ".", direction_names[d]},
              3, m, a, d);
    status_bins = '{
        "ok",
        "error",
        "aborted",
        "watchdog",
        "integrity",
        "rej_dims",
        "rej_format",
        "rej_ss",
        "rej_align",
        "rej_range",
        "rej_view",
        "rej_fit",
        "rej_reserved",
        "rej_desc_err",
        "rej_overlap"
    };
    foreach (status_bins[i]) bin_names.push_back({"status.", status_bins[i]});
    foreach (bin_names[i]) hits[bin_names[i]] = 0;
  endfunction

  function void add_cross_bin(string name, int cross_id, int first, int second, int third);
    bin_names.push_back(name);
    bin_cross.push_back(cross_id);
    bin_value.push_back('{first, second, third});
  endfunction

  // Pick a cross bin not hit yet for the next draw to aim at, or return 0 when all are hit
  function int pick_missed(output int first, output int second, output int third);
    int missed[$];
    int pick;
    foreach (bin_cross[i]) if (hits[bin_names[i]] == 0) missed.push_back(i);
    if (missed.size() == 0) return 0;
    pick   = missed[$urandom_range(missed.size()-1, 0)];
    first  = bin_value[pick][0];
    second = bin_value[pick][1];
    third  = bin_value[pick][2];
    return bin_cross[pick];
  endfunction

  // Pick a rejection status bin not hit yet, or return an empty name when all are hit
  function string pick_missed_rejection();
    string missed[$];
    foreach (status_bins[i])
    if (status_bins[i].substr(0, 3) == "rej_" && hits[{"status.", status_bins[i]}] == 0)
      missed.push_back(status_bins[i]);
    if (missed.size() == 0) return "";
    return missed[$urandom_range(missed.size()-1, 0)];
  endfunction

  static function string status_bin(bit [7:0] status);
    case (status)
      ST_OK: return "ok";
      ST_ERROR: return "error";
      ST_ABORTED: return "aborted";
      ST_WATCHDOG: return "watchdog";
      ST_INTEGRITY: return "integrity";
      ST_REJ_DIMS: return "rej_dims";
      ST_REJ_FORMAT: return "rej_format";
      ST_REJ_SS: return "rej_ss";
      ST_REJ_ALIGN: return "rej_align";
      ST_REJ_RANGE: return "rej_range";
      ST_REJ_VIEW: return "rej_view";
      ST_REJ_FIT: return "rej_fit";
      ST_REJ_RESERVED: return "rej_reserved";
      ST_REJ_DESC_ERR: return "rej_desc_err";
      8'h19: return "rej_overlap";
      default: return "";
    endcase
  endfunction

  function void count(string name);
    if (hits.exists(name)) hits[name]++;
  endfunction

  // Every record samples its status, and a rendered job its mode, format and view
  function void sample (mvr_ref_result r, bit [7:0] status);
    string bin = status_bin(status);
    status_cg.sample(status);
    if (bin != "") count({"status.", bin});
    if (status >= ST_REJ_DIMS || r.view == null || !r.view.valid) return;
    if (r.desc.mode > 2 || r.desc.format > 2 || r.desc.ss_log2 > 2) return;
    render_cg.sample(r.desc.mode, r.desc.format, r.view.major, r.view.dir_neg, r.desc.ss_log2);
    count({
          "mode_format_ss.",
          mode_names[r.desc.mode],
          ".",
          format_names[r.desc.format],
          ".",
          ss_names[r.desc.ss_log2]
          });
    count({
          "major_direction_ss.",
          axis_names[r.view.major],
          ".",
          direction_names[r.view.dir_neg],
          ".",
          ss_names[r.desc.ss_log2]
          });
    count({
          "mode_major_direction.",
          mode_names[r.desc.mode],
          ".",
          axis_names[r.view.major],
          ".",
          direction_names[r.view.dir_neg]
          });
  endfunction

  // Print the bins hit and the bins missed, one line each
  function void report(string test_name);
    int hit = 0;
    foreach (bin_names[i]) if (hits[bin_names[i]] != 0) hit++;
    $display("[%s] regression coverage: %0d of %0d bins hit", test_name, hit, bin_names.size());
    foreach (bin_names[i])
    $display(
        "[%s] bin %s %s %0d",
        test_name,
        bin_names[i],
        (hits[bin_names[i]] != 0) ? "hit" : "missed",
        hits[bin_names[i]]
    );
  endfunction
endclass
