// AXI memory model for the front end and warp tests

module fe_axi_mem #(
    parameter int unsigned PORTS = 1,
    parameter int unsigned LATENCY = 40,
    parameter type axi_req_t = mvr_pkg::axi_req_t,
    parameter type axi_rsp_t = mvr_pkg::axi_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  axi_req_t req_i [PORTS],
    output axi_rsp_t rsp_o [PORTS]
);

  import mvr_pkg::*;

  typedef struct {
    axi_ax_t ax;
    longint  due;
  } pending_t;

  typedef struct {
    axi_b_t b;
    longint due;
  } bresp_t;

  // Sparse byte store, unwritten bytes read as a hash of the address
  logic [7:0] bytes[axi_addr_t];

  // Address ranges that answer an error, SLVERR unless given
  axi_addr_t error_lo[$];
  axi_addr_t error_hi[$];
  logic [1:0] error_resp[$];

  // Every accepted request, per port, for the checks
  axi_ax_t ar_log[PORTS][$];
  axi_ax_t aw_log[PORTS][$];

  int unsigned stall_percent = 0;
  longint cycle = 0;

  pending_t ar_queue[PORTS][$];
  int unsigned r_beat[PORTS];
  axi_ax_t aw_queue[PORTS][$];
  axi_w_t w_queue[PORTS][$];
  bresp_t b_queue[PORTS][$];

  function automatic logic [7:0] read_byte(axi_addr_t addr);
    if (bytes.exists(addr)) return bytes[addr];
    return addr[7:0] ^ addr[15:8] ^ 8'h5A;
  endfunction

  function automatic void write_byte(axi_addr_t addr, logic [7:0] value);
    bytes[addr] = value;
  endfunction

  function automatic void write_word(axi_addr_t addr, logic [31:0] value);
    for (int i = 0; i < 4; i++) bytes[addr+i] = value[8*i+:8];
  endfunction

  function automatic logic [31:0] read_word(axi_addr_t addr);
    logic [31:0] value;
    for (int i = 0; i < 4; i++) value[8*i+:8] = read_byte(addr + i);
    return value;
  endfunction

  function automatic axi_data_t read_beat(axi_addr_t addr);
    axi_data_t value;
    for (int i = 0; i < 16; i++) value[8*i+:8] = read_byte(addr + i);
    return value;
  endfunction

  function automatic logic is_error(axi_addr_t addr);
    foreach (error_lo[i]) begin
      if (addr >= error_lo[i] && addr < error_hi[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [1:0] resp_of(axi_addr_t addr);
    foreach (error_lo[i]) begin
      if (addr >= error_lo[i] && addr < error_hi[i]) return error_resp[i];
    end
    return AXI_RESP_OKAY;
  endfunction

  function automatic void add_error(axi_addr_t lo, axi_addr_t hi,
                                    logic [1:0] resp = AXI_RESP_SLVERR);
    error_lo.push_back(lo);
    error_hi.push_back(hi);
    error_resp.push_back(resp);
  endfunction

  function automatic void clear_errors();
    error_lo.delete();
    error_hi.delete();
    error_resp.delete();
  endfunction

  function automatic logic ready_now();
    return ($urandom_range(99) >= stall_percent);
  endfunction

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rsp_o[port] <= '0;
        ar_queue[port].delete();
        aw_queue[port].delete();
        w_queue[port].delete();
        b_queue[port].delete();
        r_beat[port] = 0;
      end else begin
        axi_rsp_t rsp;
        rsp = rsp_o[port];

        // Accept requests
        if (req_i[port].ar_valid && rsp.ar_ready) begin
          pending_t p;
          p.ax  = req_i[port].ar;
          p.due = cycle + LATENCY;
          ar_queue[port].push_back(p);
          ar_log[port].push_back(req_i[port].ar);
        end
        if (req_i[port].aw_valid && rsp.aw_ready) begin
          aw_queue[port].push_back(req_i[port].aw);
          aw_log[port].push_back(req_i[port].aw);
        end
        if (req_i[port].w_valid && rsp.w_ready) w_queue[port].push_back(req_i[port].w);

        // Read data in order, one burst after the other
        if (rsp.r_valid && req_i[port].r_ready) begin
          rsp.r_valid = 1'b0;
          if (rsp.r.last) begin
            void'(ar_queue[port].pop_front());
            r_beat[port] = 0;
          end else begin
            r_beat[port]++;
          end
        end
        if (!rsp.r_valid && ar_queue[port].size() != 0 && ar_queue[port][0].due <= cycle &&
            ready_now()) begin
          axi_addr_t addr;
          addr = ar_queue[port][0].ax.addr + 16 * r_beat[port];
          rsp.r_valid = 1'b1;
          rsp.r.id = ar_queue[port][0].ax.id;
          rsp.r.data = read_beat(addr);
          rsp.r.resp = resp_of(addr);
          rsp.r.last = r_beat[port] == int'(ar_queue[port][0].ax.len);
        end

        // Write a burst once its address and last beat are in
        if (aw_queue[port].size() != 0) begin
          int unsigned beats;
          beats = 0;
          for (int i = 0; i < w_queue[port].size(); i++) begin
            if (beats == 0 && w_queue[port][i].last) beats = i + 1;
          end
          if (beats != 0) begin
            axi_ax_t aw;
            bresp_t br;
            logic error;
            aw = aw_queue[port].pop_front();
            error = 1'b0;
            for (int unsigned beat = 0; beat < beats; beat++) begin
              axi_w_t w;
              w = w_queue[port].pop_front();
              if (is_error(aw.addr + 16 * beat)) error = 1'b1;
              for (int i = 0; i < 16; i++) begin
                if (w.strb[i]) bytes[aw.addr+16*beat+i] = w.data[8*i+:8];
              end
            end
            br.b.id = aw.id;
            br.b.resp = error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
            br.due = cycle + LATENCY;
            b_queue[port].push_back(br);
          end
        end

        // Write responses
        if (rsp.b_valid && req_i[port].b_ready) begin
          rsp.b_valid = 1'b0;
          void'(b_queue[port].pop_front());
        end
        if (!rsp.b_valid && b_queue[port].size() != 0 && b_queue[port][0].due <= cycle) begin
          rsp.b_valid = 1'b1;
          rsp.b = b_queue[port][0].b;
        end

        rsp.ar_ready = ready_now();
        rsp.aw_ready = ready_now();
        rsp.w_ready  = ready_now();
        rsp_o[port] <= rsp;
      end
    end
  end

  always @(posedge clk_i) cycle <= cycle + 1;

endmodule
