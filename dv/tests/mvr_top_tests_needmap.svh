// Flipped bits in the compositor's need map

    localparam int NEED_MAP_LOG_BASE = 1024;

    // Registry entry of the need map, or null
    function mvr_tb_ram need_map_ram();
      mvr_tb_ram_registry::link();
      foreach (mvr_tb_ram_registry::rams[i])
      if (mvr_tb_ram::find(mvr_tb_ram_registry::rams[i].path, ".u_ahead.u_map") >= 0)
        return mvr_tb_ram_registry::rams[i];
      return null;
    endfunction

    // Ramp jobs of 8 x 12 x 12 u16 voxels seen along +Z, whose taken samples reach brick
    // (0, 1, 2) of the next layer only through their gradient neighbours. The map is armed
    // for one flip ahead of one of its reads. A single-bit flip of the word that holds the
    // brick's row (plane 0, row 2, logged as 1,026) keeps the brick needed, and double-bit
    // flips of any word, without and with the brick poisoned, set flag bit 1. Each flip counts
    // one event at its read, because the word is written back. The map feeds nothing else,
    // so the base plane and the CRC stay those of the model.
    task needmap_ecc();
      int signed m[3][4];
      int bit_counts[4] = '{1, 1, 2, 2};
      bit poisoned[4] = '{1, 1, 0, 1};
      int targets[4] = '{2, -1, -1, -1};
      mvr_tb_ram map;
      if (env.loopback) return;
      map = need_map_ram();
      if (map == null) begin
        env.fail("need map", "no need map in the RAM registry");
        return;
      end
      $display("[%s] need map %s: %0d tiles of %0d bits, words %0d", env.test_name, map.path,
               map.tiles.size(), map.width, map.words);
      smooth_lut(8'h72, 200);
      env.host.write_ok(REG_ABORT_POLICY, 0);
      mvr_tb_views::axis(2, 1, m);
      foreach (bit_counts[k]) needmap_case(map, m, bit_counts[k], poisoned[k], targets[k]);
    endtask

    task needmap_case(mvr_tb_ram map, int signed m[3][4], int bit_count, bit poisoned, int target);
      mvr_ref_desc d = gradient_job(2, 96, 0, m, 0);
      longint unsigned addr = d.brick_addr(0, 1, 2);
      mvr_tb_flip_budget budget = new(1);
      mvr_ref_result r;
      record_t rec;
      string label;
      int beats = 0;
      int word = -1;
      int map_entries = 0;
      int axi_entries = 0;
      int other_entries = 0;
      bit [31:0] count, info, index;
      bit [7:0] flags;

      label = $sformatf("%s flip of %s%s", bit_count == 1 ? "single-bit" : "double-bit",
                        target < 0 ? "any word" : $sformatf("word %0d", NEED_MAP_LOG_BASE + target),
                        poisoned ? ", brick (0, 1, 2) poisoned" : "");
      if (poisoned) env.mem.add_error(addr, 16, AXI_RESP_SLVERR);
      env.submit(d);
      r = env.expected[$];
      flags = {6'h0, r.poison_used, r.lut_loaded};
      if (r.status != (poisoned ? ST_ERROR : ST_OK) || flags != (poisoned ? 8'h03 : 8'h01))
        env.fail(label, $sformatf("model predicts %s with flags %02h, expected %s with %02h",
                                  r.allowed_text(), flags, poisoned ? "ST_ERROR" : "ST_OK",
                                  poisoned ? 8'h03 : 8'h01));

      // A corrected read changes nothing, and an uncorrectable one makes the job end with
      // ST_ERROR and flag bit 1 set
      if (bit_count == 1) begin
        r.need_corrected = 1;
      end else begin
        r.allowed.delete();
        r.allowed.push_back(ST_ERROR);
        r.status = ST_ERROR;
        r.need_uncorrected = 1;
        r.poison_used = 1;
      end

      ecc_clear();
      map.flipped_ever.delete();
      map.target = target;
      map.arm(bit_count, budget, target < 0 ? $urandom_range(8, 0) : 0, 0);
      env.doorbell();
      env.wait_and_check();
      map.disarm();
      map.target = -1;
      env.mem.clear_errors();
      rec = record_of(d.job_id);
      if (poisoned) beats = env.vox[0].error_beats(addr, d.brick_bytes()) +
          env.vox[1].error_beats(addr, d.brick_bytes());
      foreach (map.flipped_ever[w]) word = w;

      // One flip, read once, and the record's counts
      $display("[%s] %s: job %04h, %0d flips, %0d read, %0d corrected and %0d uncorrectable events at the map, word %0d, %0d erroring beats",
               env.test_name, label, d.job_id, map.flips_made(), map.flips_read(), map.corrected,
               map.uncorrected, word, beats);
      if (map.flips_made() != 1 || map.flips_read() != 1 || map.flipped_ever.size() != 1 ||
          (target >= 0 && word != target))
        env.fail(label, $sformatf("%0d flips of word %0d, %0d read, expected one flip that was read",
                                  map.flips_made(), word, map.flips_read()));
      foreach (map.faults[f]) env.fail(label, map.faults[f]);
      map.faults.delete();
      if (poisoned && beats != 1)
        env.fail(label, $sformatf("the memory answered %0d erroring beats, expected 1", beats));
      if (rec.corrected != (bit_count == 1 ? 1 : 0) ||
          rec.uncorrected != (bit_count == 1 ? 0 : 1) + beats)
        env.fail(label, $sformatf("record corrected %0d and uncorrected %0d, expected %0d and %0d",
                                  rec.corrected, rec.uncorrected, bit_count == 1 ? 1 : 0,
                                  (bit_count == 1 ? 0 : 1) + beats));
      if (map.corrected + map.uncorrected != 1)
        env.fail(label, $sformatf("%0d events at the map, expected 1",
                                  map.corrected + map.uncorrected));
      $display("[%s] %s: record status %02h, corrected %0d, uncorrected %0d, flags %02h",
               env.test_name, label, rec.status, rec.corrected, rec.uncorrected, rec.flags);

      // The log holds the map's word and the erroring beat
      env.host.read_ok(REG_ELOG_COUNT, count);
      repeat (count[4:0]) begin
        array_id_e id;
        env.host.read_ok(REG_ELOG_INFO, info);
        env.host.read_ok(REG_ELOG_INDEX, index);
        env.host.write_ok(REG_ELOG_POP, 0);
        id = array_id_e'(info[19:16]);
        $display("[%s] %s: log entry job %04h, %s, kind %0d, index %0d", env.test_name, label,
                 info[15:0], id.name(), info[21:20], index);
        if (info[15:0] != d.job_id)
          env.fail(label, $sformatf("log entry of job %04h, expected %04h", info[15:0], d.job_id));
        if (id == ARR_ACCUM) begin
          map_entries++;
          if (info[21:20] != (bit_count == 1 ? 2'd1 : 2'd2) ||
              index != 32'(NEED_MAP_LOG_BASE + word))
            env.fail(label, $sformatf("map entry of kind %0d at index %0d, expected kind %0d at %0d",
                                      info[21:20], index, bit_count == 1 ? 1 : 2,
                                      NEED_MAP_LOG_BASE + word));
        end else if (id inside {ARR_AXI_VOX0, ARR_AXI_VOX1}) begin
          axi_entries++;
          if (info[21:20] != 2'd3 || index != 32'(addr >> 4))
            env.fail(label, $sformatf("voxel port entry of kind %0d at index %08h, expected kind 3 at %08h",
                                      info[21:20], index, 32'(addr >> 4)));
        end else begin
          other_entries++;
        end
      end
      if (map_entries != 1 || axi_entries != beats || other_entries != 0)
        env.fail(label, $sformatf("%0d map, %0d voxel port and %0d other log entries, expected 1, %0d and 0",
                                  map_entries, axi_entries, other_entries, beats));
    endtask
