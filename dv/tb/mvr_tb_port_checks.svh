// Top-level port checks

// Ports stay quiet in reset, voxel ports never write
property quiet_in_reset(axi_req_t req);
  @(posedge clk) !rst_n |-> !req.ar_valid && !req.aw_valid && !req.w_valid && !req.r_ready && !req.b_ready;
endproperty
assert property (quiet_in_reset(vox0.req));
assert property (quiet_in_reset(vox1.req));
assert property (quiet_in_reset(shr.req));
assert property (@(posedge clk) !rst_n |-> !apb.rsp.pready && !apb.rsp.pslverr && apb.rsp.prdata == 0 && !irq);
assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> shr.req.b_ready);
assert property (@(posedge clk) disable iff (!rst_n) !vox0.req.aw_valid && !vox0.req.w_valid && vox0.req.b_ready);
assert property (@(posedge clk) disable iff (!rst_n) !vox1.req.aw_valid && !vox1.req.w_valid && vox1.req.b_ready);

// Handshake stability on the voxel and shared read address channels
assert property (@(posedge clk) disable iff (!rst_n)
                 vox0.req.ar_valid && !vox0.rsp.ar_ready |=> vox0.req.ar_valid && $stable(
    vox0.req.ar
));
assert property (@(posedge clk) disable iff (!rst_n)
                 vox1.req.ar_valid && !vox1.rsp.ar_ready |=> vox1.req.ar_valid && $stable(
    vox1.req.ar
));
assert property (@(posedge clk) disable iff (!rst_n)
                 shr.req.ar_valid && !shr.rsp.ar_ready |=> shr.req.ar_valid && $stable(
    shr.req.ar
));
assert property (@(posedge clk) disable iff (!rst_n)
                 shr.req.aw_valid && !shr.rsp.aw_ready |=> shr.req.aw_valid && $stable(
    shr.req.aw
));

// Write data holds until it is accepted
assert property (@(posedge clk) disable iff (!rst_n)
                 shr.req.w_valid && !shr.rsp.w_ready |=> shr.req.w_valid && $stable(
    shr.req.w
));
