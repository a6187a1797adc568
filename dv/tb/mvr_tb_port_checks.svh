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

// Manager outputs change only at rising edges
time rise_time;
time release_time;
bit reset_seen = 0;
axi_req_t req_seen[3];
time change_time[$];
int change_port[$];
string change_fields[$];
int edge_violations = 0;
localparam string REQ_PORT[3] = '{"vox0_req_o", "vox1_req_o", "shr_req_o"};

function automatic string req_fields(axi_req_t previous, axi_req_t current);
  string names = "";
  if (previous.ar_valid !== current.ar_valid) names = {names, " ar_valid"};
  if (previous.ar !== current.ar) names = {names, " ar"};
  if (previous.r_ready !== current.r_ready) names = {names, " r_ready"};
  if (previous.aw_valid !== current.aw_valid) names = {names, " aw_valid"};
  if (previous.aw !== current.aw) names = {names, " aw"};
  if (previous.w_valid !== current.w_valid) names = {names, " w_valid"};
  if (previous.w !== current.w) names = {names, " w"};
  if (previous.b_ready !== current.b_ready) names = {names, " b_ready"};
  return names;
endfunction

// Queue every change after the release of reset, with the fields that changed
function automatic void note_change(int port, axi_req_t value);
  string names = req_fields(req_seen[port], value);
  req_seen[port] = value;
  if (!reset_seen || rst_n !== 1'b1 || names == "") return;
  change_time.push_back($time);
  change_port.push_back(port);
  change_fields.push_back(names);
endfunction

always @(posedge clk) rise_time = $time;
always @(negedge rst_n) reset_seen = 1;
always @(posedge rst_n) release_time = $time;
always @(vox0.req) note_change(0, vox0.req);
always @(vox1.req) note_change(1, vox1.req);
always @(shr.req) note_change(2, shr.req);

// Check the changes at the falling edge, after the rising edge between them has been noted.
// Checking in the change's own time step would race with the edge's own process. Changes
// in the time step of the reset release belong to the reset.
always @(negedge clk) begin
  while (change_time.size() != 0) begin
    time at;
    int port;
    string names;
    at = change_time.pop_front();
    port = change_port.pop_front();
    names = change_fields.pop_front();
    if (at != rise_time && at != release_time) begin
      edge_violations++;
      if (env != null) env.errors++;
      if (edge_violations <= 8)
        $error("%s:%s changed at time %0t, not at a rising edge", REQ_PORT[port], names, at);
      if (edge_violations == 8)
        $display("[%s] further output changes between edges are counted, not printed",
                 test_name);
    end
  end
end

final
  if (edge_violations > 0)
    $display("[%s] %0d manager output changes between edges", test_name, edge_violations);
