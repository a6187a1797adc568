// ECC test of every RAM

    // Tiles whose single-bit flips were read
    bit covered[string];

    // Single-bit flips in every macro and flop array behind the RAM wrapper leave the image,
    // CRC and status unchanged and are counted. With +ecc_double, a double-bit flip in each
    // array kind is flagged with the status of the abort policy instead.
    task ecc();
      if (env.loopback) return;
      if (!ecc_registry()) return;
      ecc_trace();
      env.host.write_ok(REG_SCRUB_IVAL, 4);
      if ($test$plusargs("ecc_double")) ecc_double();
      else ecc_single();
    endtask

    // Check the probes' list of RAMs against the elaborated design and print it
    function bit ecc_registry();
      int wrappers[array_id_e];
      int macros[array_id_e];
      int flop_arrays[array_id_e];
      mvr_tb_ram_registry::link();
      if (mvr_tb_ram_registry::rams.size() == 0) begin
        env.fail("ecc", "no RAM wrapper found in the design");
        return 0;
      end
      foreach (mvr_tb_ram_registry::unprotected[i])
      env.fail("ecc", $sformatf(
               "%s is not behind a RAM wrapper, so it has no ECC", mvr_tb_ram_registry::unprotected[i]));
      foreach (mvr_tb_ram_registry::rams[i]) begin
        mvr_tb_ram ram = mvr_tb_ram_registry::rams[i];
        string gap = ram.gaps();
        if (gap != "") env.fail("ecc", $sformatf("%s: %s", ram.path, gap));
        if (!wrappers.exists(ram.array_id)) begin
          macros[ram.array_id] = 0;
          flop_arrays[ram.array_id] = 0;
        end
        wrappers[ram.array_id]++;
        foreach (ram.tiles[t])
        if (ram.tiles[t].flop_array) flop_arrays[ram.array_id]++;
        else macros[ram.array_id]++;
      end
      foreach (wrappers[id])
      $display("[%s] %s: %0d RAMs, %0d macros, %0d flop arrays", env.test_name, id.name(),
               wrappers[id], macros[id], flop_arrays[id]);
      return env.errors == 0;
    endfunction

    // Print the flips, writes and events of the RAMs whose path holds +ecc_trace=TEXT
    function void ecc_trace();
      string text;
      if (!$value$plusargs("ecc_trace=%s", text)) return;
      foreach (mvr_tb_ram_registry::rams[i])
      if (mvr_tb_ram::find(mvr_tb_ram_registry::rams[i].path, text) >= 0)
        mvr_tb_ram_registry::rams[i].traced = 1;
    endfunction

    // Clear the interrupt status and the error log before a job
    task ecc_clear();
      bit [31:0] count;
      env.host.write_ok(REG_IRQ_STATUS, 32'h1FF);
      env.host.read_ok(REG_ELOG_COUNT, count);
      repeat (count[4:0]) env.host.write_ok(REG_ELOG_POP, 0);
    endtask

    // Run the submitted job to its record, emptying the error log as it fills, and check each
    // entry against the words the probes flipped
    task ecc_run(string label, bit [15:0] job_id, bit [1:0] kind, ref int logged[array_id_e]);
      bit [31:0] tail, count, info, index;
      bit done = 0;
      int copies[array_id_e];
      logged.delete();
      foreach (mvr_tb_ram_registry::rams[i]) copies[mvr_tb_ram_registry::rams[i].array_id]++;
      env.doorbell();
      while (!done) begin
        wait_cycles(100);
        env.host.read_ok(REG_RING_TAIL, tail);
        done = tail == env.head;
        env.host.read_ok(REG_ELOG_COUNT, count);
        repeat (count[4:0]) begin
          array_id_e id;
          bit known = 0;
          env.host.read_ok(REG_ELOG_INFO, info);
          env.host.read_ok(REG_ELOG_INDEX, index);
          env.host.write_ok(REG_ELOG_POP, 0);
          id = array_id_e'(info[19:16]);
          logged[id]++;

          // The specification does not say how the index counts the copies of an array, and
          // the units differ. Take it as a word of one copy, with the copy above the word (by
          // the depth or the address width) or below it (two or four interleaved banks).
          foreach (mvr_tb_ram_registry::rams[i]) begin
            mvr_tb_ram ram = mvr_tb_ram_registry::rams[i];
            int stride = 1 << $clog2(ram.depth);
            if (ram.array_id == id &&
                ((index / ram.depth < copies[id] && ram.flipped_ever.exists(int'(index % ram.depth))) ||
                 (index / stride < copies[id] && ram.flipped_ever.exists(int'(index % stride))) ||
                 ram.flipped_ever.exists(int'(index >> 1)) || ram.flipped_ever.exists(int'(index >> 2))))
              known = 1;
          end
          if (info[21:20] != kind || info[15:0] != job_id || !known) begin
            string last = "";
            for (int r = 0; r < mvr_tb_ram_registry::recent[id].size(); r++)
            last = {last, r == 0 ? "" : ", ", mvr_tb_ram_registry::recent[id][r]};
            env.fail(label, $sformatf(
                     "error log entry job %04h, array %s, kind %0d, index %0d: expected job %04h, kind %0d and a flipped word (last flips: %s)",
                     info[15:0], id.name(), info[21:20], index, job_id, kind, last));
          end
        end
      end
      env.wait_and_check(1);
    endtask

    // Check and clear the interrupt status after a job, and the interrupt line with it
    task ecc_irq(string label, bit [8:0] must_set, bit [8:0] may_set);
      bit [31:0] status;
      env.host.read_ok(REG_IRQ_STATUS, status);
      if ((status[8:0] & must_set) != must_set || (status[8:0] & ~(must_set | may_set)) != 0)
        env.fail(label, $sformatf(
                 "IRQ_STATUS expected %03h (and maybe %03h), actual %03h", must_set, may_set, status[8:0]));
      if (env.ctrl.irq !== 1'b1) env.fail(label, "irq_o low with enabled status bits set");
      env.host.write_ok(REG_IRQ_STATUS, 32'h1FF);
      wait_cycles(2);
      if (env.ctrl.irq !== 1'b0) env.fail(label, "irq_o high after the status was cleared");
    endtask

    // Single-bit flips into every tile, over jobs in both LUT banks, several views and a wide
    // thin volume, until every tile had a flip that was read. The slice buffer holds the last
    // slice of the previous layer, so only a volume of two layers or more with Ny near
    // MAX_DIM reaches its upper words. Issue slot 10 takes the eleventh brick of a brick row,
    // which only a volume wider than a strip at a shear near 1 needs. The last job's low
    // threshold turns its rays opaque early for opacity skipping. The sphere jobs skip empty
    // bricks, so that the bitmap lookup reads its line buffer.
    task ecc_single();
      string shapes[5] = '{"sphere", "noise", "sphere", "ramp", "noise"};
      int sizes[5][3] = '{'{64, 40, 28}, '{36, 48, 40}, '{40, 36, 48}, '{72, 512, 8}, '{44, 44, 44}};
      real views[5][2] = '{'{44.0, 25.0}, '{-40.0, 15.0}, '{10.0, -35.0}, '{0.0, 0.0}, '{-20.0, -30.0}};
      int signed m[3][4];
      int total_tiles = 0;
      int open_tiles;
      foreach (mvr_tb_ram_registry::rams[i]) total_tiles += mvr_tb_ram_registry::rams[i].tiles.size();
      foreach (shapes[j]) begin
        mvr_ref_desc d;
        int logged[array_id_e];
        int events[array_id_e];
        int flips[array_id_e];
        int flips_read[array_id_e];
        int probe_events = 0;
        string label;

        // Alternate the LUT sets, so that both banks are read
        mvr_tb_views::oblique(views[j][0], views[j][1], m);
        d = env.make_job(shapes[j], sizes[j][0], sizes[j][1], sizes[j][2], FMT_U12, MODE_COMPOSITE,
                         0, m, 8'h31 + 8'(j % 2), shapes[j] == "sphere", 0);

        // Size the base-plane buffer and the image to the base plane, which keeps the warp
        // short and still reads every tile of it
        begin
          mvr_ref_view view = new();
          view.compute(d);
          d.bp_pitch = 16 * ((view.bw + 1) / 2);
          d.bp_size = d.bp_pitch * view.bh;
          env.mem.fill_junk(d.bp_base, d.bp_size, env.seed + 5);
          d.img_width = view.bw;
          d.img_height = view.bh;
          d.img_pitch = (4 * view.bw + 15) / 16 * 16;
        end
        if (j == 4) d.threshold = 12'h100;

        // Ask for opacity skipping, so that the opacity sequence RAM is read if it ever is
        d.term_skip = 1;
        env.submit(d);
        env.expected[$].need_corrected = 1;
        label = $sformatf("single-bit job %04h", d.job_id);

        // Arm every RAM with a budget of its own. Small arrays such as the record queue are
        // read only a few times in a job, so they flip at their first read.
        foreach (mvr_tb_ram_registry::rams[i]) begin
          mvr_tb_ram ram = mvr_tb_ram_registry::rams[i];
          mvr_tb_flip_budget budget = new(2 * ram.tiles.size() + 4);
          ram.arm(1, budget, $urandom_range(ram.depth < 64 ? 0 : 64, 0), 32);
        end
        ecc_clear();
        mvr_tb_ram_registry::event_cycles = 0;
        ecc_run(label, d.job_id, 2'd1, logged);
        foreach (mvr_tb_ram_registry::rams[i]) mvr_tb_ram_registry::rams[i].disarm();
        ecc_irq(label, 9'h011, 9'h100);

        // Tally the flips and events of each array kind
        foreach (mvr_tb_ram_registry::rams[i]) begin
          mvr_tb_ram ram = mvr_tb_ram_registry::rams[i];
          flips[ram.array_id] += ram.flips_made();
          flips_read[ram.array_id] += ram.flips_read();
          events[ram.array_id] += ram.corrected;
          probe_events += ram.corrected;
          if (ram.uncorrected != 0)
            env.fail(label, $sformatf("%s: %0d uncorrectable events", ram.path, ram.uncorrected));
          foreach (ram.faults[k]) env.fail(label, $sformatf("%s: %s", ram.path, ram.faults[k]));
          ram.faults.delete();
          foreach (ram.tiles[t]) if (ram.tiles[t].flips_read != 0) covered[ram.tiles[t].path] = 1;
        end
        foreach (flips[id])
        $display("[%s] %s: %s %0d flips, %0d read, %0d corrected events, %0d log entries",
                 env.test_name, label, id.name(), flips[id], flips_read[id], events[id],
                 logged.exists(id) ? logged[id] : 0);
        $display("[%s] %s: record corrected %0d, %0d events at the RAMs, %0d cycles and array kinds with events",
                 env.test_name, label, env.last_record.corrected, probe_events,
                 mvr_tb_ram_registry::event_cycles);
        if (probe_events != 0 && logged.size() == 0)
          env.fail(label, "corrected events at the RAMs, none in the error log");

        // Each bitmap flip lands in a line that the leaving brick reads at the next edge, and
        // the corrected word is written back, so the flip counts exactly one event. The other
        // arrays count each corrected read that their wrappers report.
        begin
          int bitmap_flips = flips.exists(ARR_BITMAP) ? flips[ARR_BITMAP] : 0;
          int bitmap_read = flips_read.exists(ARR_BITMAP) ? flips_read[ARR_BITMAP] : 0;
          int bitmap_events = events.exists(ARR_BITMAP) ? events[ARR_BITMAP] : 0;
          int expected = probe_events - bitmap_events + bitmap_flips;
          if (bitmap_read != bitmap_flips)
            env.fail(label, $sformatf("%0d of %0d bitmap flips were not read by the brick they were made for",
                                      bitmap_flips - bitmap_read, bitmap_flips));
          if (env.last_record.corrected != expected)
            env.fail(label, $sformatf(
                     "record corrected expected %0d (%0d corrected reads at the RAMs and one per bitmap flip), actual %0d",
                     expected, probe_events - bitmap_events, env.last_record.corrected));
          if (bitmap_events != bitmap_flips)
            env.fail(label, $sformatf("ARR_BITMAP corrected events expected %0d (one per flip), actual %0d",
                                      bitmap_flips, bitmap_events));
        end
        open_tiles = total_tiles - covered.size();
        $display("[%s] %0d of %0d macro and flop arrays had a flip that was read", env.test_name,
                 covered.size(), total_tiles);
        if (open_tiles == 0) break;
      end

      // Print the coverage of each array kind
      begin
        int tiles_of[array_id_e];
        int covered_of[array_id_e];
        foreach (mvr_tb_ram_registry::rams[i]) begin
          mvr_tb_ram ram = mvr_tb_ram_registry::rams[i];
          if (!tiles_of.exists(ram.array_id)) covered_of[ram.array_id] = 0;
          tiles_of[ram.array_id] += ram.tiles.size();
          foreach (ram.tiles[t]) if (covered.exists(ram.tiles[t].path)) covered_of[ram.array_id]++;
        end
        foreach (tiles_of[id])
          $display("[%s] coverage %s: %0d of %0d arrays had a flip that was read", env.test_name,
                   id.name(), covered_of[id], tiles_of[id]);
      end

      // Every tile must have had a flip that was read
      foreach (mvr_tb_ram_registry::rams[i]) begin
        mvr_tb_ram ram = mvr_tb_ram_registry::rams[i];
        foreach (ram.tiles[t])
        if (!covered.exists(ram.tiles[t].path))
          env.fail("ecc", $sformatf(
                   "%s (%s, words %0d to %0d, bits %0d to %0d) never had a flip that was read%s",
                   ram.tiles[t].path, ram.array_id.name(), ram.tiles[t].first_row,
                   ram.tiles[t].first_row + ram.tiles[t].rows - 1, ram.tiles[t].first_bit,
                   ram.tiles[t].first_bit + ram.tiles[t].bits - 1,
                   ram.rows_read.exists(ram.tiles[t].row) ? "" : ", its words were not read in the last job"));
      end
    endtask

    // One double-bit flip per array kind, under each abort policy
    task ecc_double();
      array_id_e kinds[$];
      int signed m[3][4];
      foreach (mvr_tb_ram_registry::rams[i])
      if (!(mvr_tb_ram_registry::rams[i].array_id inside {kinds}))
        kinds.push_back(mvr_tb_ram_registry::rams[i].array_id);
      kinds.sort();
      mvr_tb_views::oblique(30.0, 25.0, m);
      foreach (kinds[k])
      for (int policy = 0; policy < 2; policy++) begin
        mvr_ref_desc d;
        mvr_tb_flip_budget budget = new(1);
        int logged[array_id_e];
        int double_read = 0;
        string label;
        status_e status;
        bit aborts;

        // The policy aborts only in the load and render stages, and the tile cache is read in
        // the warp stage and the record queue when the record is written
        aborts = policy == 1 && !(kinds[k] inside {ARR_TILE, ARR_RECQ});
        env.host.write_ok(REG_ABORT_POLICY, policy);
        status = aborts ? ST_ABORTED : ST_ERROR;
        d = env.make_job("sphere", 28, 24, 20, FMT_U12, MODE_COMPOSITE, 0, m, 8'h41,
                         kinds[k] == ARR_BITMAP);
        env.submit(d);
        env.expected[$].allowed.delete();
        env.expected[$].allowed.push_back(status);
        env.expected[$].status = status;
        env.expected[$].need_uncorrected = 1;
        env.expected[$].image_defined = 0;
        env.expected[$].cycles_undefined = kinds[k] == ARR_RECQ;
        env.expected[$].loose_poison_flag = 1;
        label = $sformatf("double-bit %s, abort_ecc %0d, job %04h", kinds[k].name(), policy,
                          d.job_id);

        // Arm every RAM of the kind on one shared flip. Each RAM waits a few reads at
        // most, because with waits of up to 400 reads the slice buffer's kind was left
        // without a flip in one case.
        foreach (mvr_tb_ram_registry::rams[i]) begin
          mvr_tb_ram ram = mvr_tb_ram_registry::rams[i];
          if (ram.array_id == kinds[k])
            ram.arm(2, budget, $urandom_range(ram.depth < 64 ? 0 : 24, 0), 0);
        end
        ecc_clear();
        ecc_run(label, d.job_id, 2'd2, logged);
        foreach (mvr_tb_ram_registry::rams[i]) begin
          mvr_tb_ram ram = mvr_tb_ram_registry::rams[i];
          if (ram.mode != 0) begin
            ram.disarm();
            double_read += ram.double_read;
            if (ram.flips_made() != 0)
              $display("[%s] %s: flipped two bits of %s, read %0d times", env.test_name, label,
                       ram.path, ram.double_read);
            if (ram.corrected != 0)
              env.fail(label, $sformatf("%s: %0d corrected events", ram.path, ram.corrected));
            foreach (ram.faults[f]) env.fail(label, $sformatf("%s: %s", ram.path, ram.faults[f]));
            ram.faults.delete();
          end
        end
        if (budget.left != 0) env.fail(label, "no read of the kind to flip ahead of");
        else if (double_read == 0) env.fail(label, "the double-bit flip was never read");
        if (!logged.exists(kinds[k]))
          env.fail(label, "no uncorrectable entry of the kind in the error log");
        ecc_irq(label, aborts ? 9'h025 : 9'h023, 9'h100);

        // Start from reset, so that no stale bank or flipped word reaches the next case
        env.reset_dut();
        env.host.write_ok(REG_SCRUB_IVAL, 4);
      end
      env.host.write_ok(REG_ABORT_POLICY, 0);
    endtask
