// Descriptor fetch order

// Port events of one job of a run, in cycles of the bus models, 0 where the job had none
class mvr_ref_ring_job;
  string label;
  int unsigned slot;
  bit rejected;
  bit aborted;
  longint unsigned desc_read;
  longint unsigned desc_last;
  longint unsigned last_voxel;
  longint unsigned last_bp_response;
  longint unsigned last_warp_request;
  longint unsigned record_response;

  // Earliest cycle in which the job can have left the render stage. A rendered job leaves
  // in the third cycle after its last base-plane write response, an aborted one after its
  // outstanding reads and writes have drained.
  function longint unsigned render_exit();
    if (aborted)
      return (last_voxel > last_bp_response) ? last_voxel : last_bp_response;
    return last_bp_response + 3;
  endfunction

  // Earliest cycle in which the job can be out of every stage and wait only for its record
  function longint unsigned stages_left();
    if (rejected) return desc_last;
    if (aborted) return render_exit();
    return last_warp_request;
  endfunction
endclass

// The engine reads slot F only while the check stage is free and the record queue has a
// free entry. The check stage holds a job from its descriptor read until it is rejected or
// passed on to a free load stage. The load stage frees when its job enters the render
// stage, which it can do only once the job ahead of it has left the render stage. From
// the port events of a run that starts with every stage empty this gives the earliest
// cycle of each descriptor read address.
class mvr_ref_fetch_order;
  mvr_ref_ring_job jobs[$];
  int unsigned queue_depth;

  function new(int unsigned depth);
    queue_depth = depth;
  endfunction

  // Earliest read address handshake of job `index`, with the event that sets it
  function longint unsigned earliest(int index, output string reason);
    longint unsigned bound = 0;
    int ahead[$];
    reason = "";
    if (index == 0) return 0;

    // Check the previous descriptor's data in
    bound = jobs[index-1].desc_last + 1;
    reason = $sformatf("%s's descriptor data ends in cycle %0d", jobs[index-1].label,
                       jobs[index-1].desc_last);

    // Wait for the previous job to leave the check stage for a free load stage
    if (!jobs[index-1].rejected) begin
      for (int k = index - 2; k >= 0 && ahead.size() < 2; k--)
        if (!jobs[k].rejected) ahead.push_back(k);
      if (ahead.size() == 2 && jobs[ahead[1]].render_exit() > bound) begin
        bound = jobs[ahead[1]].render_exit();
        reason = $sformatf(
            "%s holds the check stage until %s leaves the load stage, which is after %s leaves the render stage, not before cycle %0d",
            jobs[index-1].label, jobs[ahead[0]].label, jobs[ahead[1]].label, bound);
      end
    end

    // Wait for a free record queue entry
    if (index >= int'(queue_depth) && jobs[index-queue_depth].record_response > bound) begin
      bound = jobs[index-queue_depth].record_response;
      reason = $sformatf("the record queue is full until %s's record response in cycle %0d",
                         jobs[index-queue_depth].label, bound);
    end
    return bound;
  endfunction

  // Jobs that may be out of every stage and not yet recorded in a cycle, counted generously
  // by `margin` cycles on either side
  function int unsigned waiting_for_record(longint unsigned cycle, int unsigned margin);
    int unsigned count = 0;
    foreach (jobs[i])
      if (jobs[i].desc_read != 0 && jobs[i].stages_left() <= cycle + margin &&
          (jobs[i].record_response == 0 || jobs[i].record_response + margin >= cycle))
        count++;
    return count;
  endfunction
endclass
