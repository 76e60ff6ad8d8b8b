// Memory mover unit testbench: a latency and stall model of device memory, a
// scratchpad model, and an independent 36-bit packing function
module tb_dma;
  import snk_pkg::*;

  parameter int unsigned LANES = 8;

  localparam int unsigned RowW = LANES * CoeffW;
  localparam longint ErrBase = 64'h40_0000;
  localparam longint ErrSize = 4096;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // Interfaces
  snk_mem_rd_if ring_rd ();
  snk_mem_rd_if ctx_rd ();
  snk_mem_wr_if rec_wr ();
  snk_uop_if load_uop ();
  snk_uop_if store_uop ();
  snk_spad_wr_if #(.LANES(LANES)) spad_wr ();
  snk_spad_rd_if #(.LANES(LANES)) spad_rd ();
  snk_pwr_if pwr ();

  // AXI
  logic                awvalid;
  logic                awready;
  logic [  AxiIdW-1:0] awid;
  logic [AxiAddrW-1:0] awaddr;
  logic [         7:0] awlen;
  logic [         2:0] awsize;
  logic [         1:0] awburst;
  logic [         3:0] awcache;
  logic [         2:0] awprot;
  logic                wvalid;
  logic                wready;
  logic [AxiDataW-1:0] wdata;
  logic [AxiStrbW-1:0] wstrb;
  logic                wlast;
  logic                bvalid;
  logic                bready;
  logic [         1:0] bresp;
  logic                arvalid;
  logic                arready;
  logic [  AxiIdW-1:0] arid;
  logic [AxiAddrW-1:0] araddr;
  logic [         7:0] arlen;
  logic [         2:0] arsize;
  logic [         1:0] arburst;
  logic [         3:0] arcache;
  logic [         2:0] arprot;
  logic                rvalid;
  logic                rready;
  logic [AxiDataW-1:0] rdata;
  logic [         1:0] rresp;
  logic                rlast;

  // Datapath clock gated as the power controller would
  logic                clk_dp;
  logic                dp_enable;
  logic                dp_extra;

  // The enable is forced on in reset, as the power controller does
  assign dp_enable = !rst_n || load_uop.busy || store_uop.busy || load_uop.valid || store_uop.valid || dp_extra;

  snk_clk_gate u_gate (
      .clk      (clk),
      .enable   (dp_enable),
      .test_en  (1'b0),
      .gated_clk(clk_dp)
  );

  // Early error notice to the sequencer, checked at the top level
  logic [1:0] transfer_error;

  snk_dma #(
      .LANES(LANES)
  ) dut (
      .clk           (clk),
      .clk_dp        (clk_dp),
      .rst_n         (rst_n),
      .m_axi_awvalid (awvalid),
      .m_axi_awready (awready),
      .m_axi_awid    (awid),
      .m_axi_awaddr  (awaddr),
      .m_axi_awlen   (awlen),
      .m_axi_awsize  (awsize),
      .m_axi_awburst (awburst),
      .m_axi_awcache (awcache),
      .m_axi_awprot  (awprot),
      .m_axi_wvalid  (wvalid),
      .m_axi_wready  (wready),
      .m_axi_wdata   (wdata),
      .m_axi_wstrb   (wstrb),
      .m_axi_wlast   (wlast),
      .m_axi_bvalid  (bvalid),
      .m_axi_bready  (bready),
      .m_axi_bid     ('0),
      .m_axi_bresp   (bresp),
      .m_axi_arvalid (arvalid),
      .m_axi_arready (arready),
      .m_axi_arid    (arid),
      .m_axi_araddr  (araddr),
      .m_axi_arlen   (arlen),
      .m_axi_arsize  (arsize),
      .m_axi_arburst (arburst),
      .m_axi_arcache (arcache),
      .m_axi_arprot  (arprot),
      .m_axi_rvalid  (rvalid),
      .m_axi_rready  (rready),
      .m_axi_rid     ('0),
      .m_axi_rdata   (rdata),
      .m_axi_rresp   (rresp),
      .m_axi_rlast   (rlast),
      .ring_rd       (ring_rd),
      .ctx_rd        (ctx_rd),
      .rec_wr        (rec_wr),
      .load_uop      (load_uop),
      .store_uop     (store_uop),
      .transfer_error(transfer_error),
      .spad_wr       (spad_wr),
      .spad_rd       (spad_rd),
      .pwr           (pwr)
  );

  int unsigned errors = 0;
  int unsigned cycle = 0;
  always @(posedge clk) cycle++;

  task automatic fail(string msg);
    $error("%s", msg);
    errors++;
  endtask

  // The store engine is empty after a reset, so it takes a micro-op in the first cycle after
  logic rst_n_q = 1'b0;
  always @(posedge clk) begin
    rst_n_q <= rst_n;
    if (rst_n && !rst_n_q && !store_uop.ready)
      fail("store engine not ready in the first cycle after reset");
  end

  // ---------------------------------------------------------------------------
  // Device memory model: beats keyed by beat address, never reset by rst_n
  // ---------------------------------------------------------------------------
  logic [AxiDataW-1:0] mem[longint];

  // Knobs
  int unsigned rd_latency = 20;
  int unsigned wr_latency = 10;
  int unsigned p_arready = 100;
  int unsigned p_rvalid = 100;
  int unsigned p_awready = 100;
  int unsigned p_wready = 100;
  int unsigned p_bvalid = 100;
  int unsigned p_spad_wr = 100;
  int unsigned p_spad_rd = 100;

  function automatic bit in_err(longint addr);
    return addr >= ErrBase && addr < ErrBase + ErrSize;
  endfunction

  function automatic logic [AxiDataW-1:0] mem_beat(longint addr);
    longint key = addr >> 6;
    return mem.exists(key) ? mem[key] : '0;
  endfunction

  typedef struct {
    longint addr;
    int unsigned len;
    int unsigned ready_at;
  } burst_t;

  burst_t ar_q[$];
  burst_t aw_q[$];
  burst_t b_q[$];
  logic [AxiDataW-1:0] w_data_q[$];
  logic [AxiStrbW-1:0] w_strb_q[$];
  bit w_last_q[$];
  int unsigned r_beat = 0;
  int unsigned reads_out = 0;
  int unsigned max_reads_out = 0;
  int unsigned writes_out = 0;
  int unsigned max_writes_out = 0;
  int unsigned r_valid_cycles = 0;
  int unsigned stray_w_beats = 0;
  longint unsigned burst_addrs[$];

  // AR
  always @(posedge clk) begin
    if (arvalid && arready) begin
      burst_t b;
      b.addr = araddr;
      b.len = arlen;
      b.ready_at = cycle + rd_latency;
      ar_q.push_back(b);
      burst_addrs.push_back(araddr);
      reads_out++;
      if (reads_out > max_reads_out) max_reads_out = reads_out;
    end
    arready <= ($urandom % 100) < p_arready;
  end

  // R, in order
  always @(posedge clk) begin
    if (rvalid) r_valid_cycles++;
    if (rvalid && rready) begin
      if (rlast) begin
        void'(ar_q.pop_front());
        r_beat = 0;
        reads_out--;
      end else begin
        r_beat++;
      end
    end
    if (!(rvalid && !rready)) begin
      if (ar_q.size() != 0 && cycle >= ar_q[0].ready_at && ($urandom % 100) < p_rvalid) begin
        automatic longint a = ar_q[0].addr + 64 * r_beat;
        rvalid <= 1'b1;
        rdata  <= mem_beat(a);
        rresp  <= in_err(a) ? 2'b10 : 2'b00;
        rlast  <= r_beat == ar_q[0].len;
      end else begin
        rvalid <= 1'b0;
      end
    end
  end

  // AW and W; W may arrive before its AW
  always @(posedge clk) begin
    if (awvalid && awready) begin
      burst_t b;
      b.addr = awaddr;
      b.len = awlen;
      b.ready_at = 0;
      aw_q.push_back(b);
      burst_addrs.push_back(awaddr);
      writes_out++;
      if (writes_out > max_writes_out) max_writes_out = writes_out;
    end
    if (wvalid && wready) begin
      w_data_q.push_back(wdata);
      w_strb_q.push_back(wstrb);
      w_last_q.push_back(wlast);
    end
    // Pair whole bursts with their beats
    while (aw_q.size() != 0 && w_data_q.size() > aw_q[0].len) begin
      automatic burst_t b = aw_q.pop_front();
      for (int i = 0; i <= b.len; i++) begin
        automatic logic [AxiDataW-1:0] d = w_data_q.pop_front();
        automatic logic [AxiStrbW-1:0] s = w_strb_q.pop_front();
        automatic bit l = w_last_q.pop_front();
        automatic longint key = (b.addr >> 6) + i;
        automatic logic [AxiDataW-1:0] old = mem.exists(key) ? mem[key] : '0;
        if (l != (i == b.len))
          fail($sformatf("WLAST wrong on beat %0d of a %0d-beat burst", i, b.len + 1));
        if (!in_err(b.addr)) begin
          for (int k = 0; k < AxiStrbW; k++) if (s[k]) old[8*k+:8] = d[8*k+:8];
          mem[key] = old;
        end
      end
      b.ready_at = cycle + wr_latency;
      b_q.push_back(b);
    end
    awready <= ($urandom % 100) < p_awready;
    wready  <= ($urandom % 100) < p_wready;
  end

  // B
  always @(posedge clk) begin
    if (bvalid && bready) begin
      void'(b_q.pop_front());
      writes_out--;
    end
    if (!(bvalid && !bready)) begin
      if (b_q.size() != 0 && cycle >= b_q[0].ready_at && ($urandom % 100) < p_bvalid
          && !(bvalid && bready && b_q.size() < 2)) begin
        automatic int idx = (bvalid && bready) ? 0 : 0;
        bvalid <= 1'b1;
        bresp  <= in_err(b_q[idx].addr) ? 2'b10 : 2'b00;
      end else begin
        bvalid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scratchpad model: rows by number, responses in order after four cycles
  // ---------------------------------------------------------------------------
  logic [RowW-1:0] spad[int unsigned];
  logic [RowW-1:0] spad_rsp_q[$];
  int unsigned spad_rsp_at[$];

  always @(posedge clk) begin
    if (spad_wr.req_valid && spad_wr.req_ready) begin
      spad[spad_wr.req_row] = spad_wr.req_data;
    end
    spad_wr.req_ready <= rst_n && ($urandom % 100) < p_spad_wr;
  end

  always @(posedge clk) begin
    if (spad_rd.req_valid && spad_rd.req_ready) begin
      spad_rsp_q.push_back(spad.exists(spad_rd.req_row) ? spad[spad_rd.req_row] : '0);
      spad_rsp_at.push_back(cycle + 4);
    end
    // The scratchpad shares the reset, so its pipeline empties
    if (!rst_n) begin
      spad_rsp_q.delete();
      spad_rsp_at.delete();
    end
    if (spad_rsp_q.size() != 0 && cycle >= spad_rsp_at[0]) begin
      spad_rd.rsp_valid <= 1'b1;
      spad_rd.rsp_data  <= spad_rsp_q.pop_front();
      void'(spad_rsp_at.pop_front());
    end else begin
      spad_rd.rsp_valid <= 1'b0;
    end
    spad_rd.req_ready <= rst_n && ($urandom % 100) < p_spad_rd;
  end

  // ---------------------------------------------------------------------------
  // Independent packing: coefficient k at stream bits [36k +: 36]
  // ---------------------------------------------------------------------------
  typedef logic [CoeffW-1:0] coeff_t;

  function automatic void pack_into_mem(longint base, coeff_t coeffs[$]);
    byte unsigned bytes[];
    int unsigned nbytes = (coeffs.size() * 36 + 7) / 8;
    bytes = new[nbytes];
    foreach (bytes[i]) bytes[i] = 0;
    foreach (coeffs[k]) begin
      for (int i = 0; i < 36; i++) begin
        longint bitpos = 64'(k) * 36 + i;
        if (coeffs[k][i]) bytes[bitpos/8] |= 8'(1 << (bitpos % 8));
      end
    end
    for (int b = 0; b < nbytes; b += 64) begin
      logic [AxiDataW-1:0] beat = '0;
      for (int i = 0; i < 64 && b + i < nbytes; i++) beat[8*i+:8] = bytes[b+i];
      mem[(base+b)>>6] = beat;
    end
  endfunction

  function automatic coeff_t unpack_from_mem(longint base, int unsigned k);
    coeff_t value;
    for (int i = 0; i < 36; i++) begin
      longint bitpos = 64'(k) * 36 + i;
      logic [AxiDataW-1:0] beat = mem_beat(base + (bitpos / 512) * 64);
      value[i] = beat[bitpos%512];
    end
    return value;
  endfunction

  function automatic coeff_t random_coeff();
    return {$urandom, $urandom} % 64'h0_000F_FFFF_FFFF;
  endfunction

  // ---------------------------------------------------------------------------
  // Micro-op drivers and retire checks
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [TagW-1:0] tag;
    int unsigned row;
    int unsigned first_row;
    int unsigned num_rows;
    longint addr;
  } op_t;

  op_t load_q[$];
  op_t store_q[$];
  logic [TagW-1:0] load_exp_tag[$];
  err_e load_exp_err[$];
  bit load_exp_any[$];
  logic [TagW-1:0] store_exp_tag[$];
  err_e store_exp_err[$];
  bit store_exp_any[$];
  int unsigned p_issue = 100;
  logic [TagW-1:0] next_tag = 1;

  function automatic issue_t make_issue(op_t op, bit store);
    issue_t it;
    it = '0;
    it.tag = op.tag;
    it.uop.unit = store ? UNIT_DMA_WR : UNIT_DMA_RD;
    it.uop.op = store ? DmaOpStore : DmaOpLoad;
    it.uop.first_row = LimbRowW'(op.first_row);
    it.uop.num_rows = (LimbRowW + 1)'(op.num_rows);
    it.uop.mem_addr = AxiAddrW'(op.addr);
    if (store) it.uop.src[0].row = SpadRowW'(op.row);
    else it.uop.dst[0].row = SpadRowW'(op.row);
    return it;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      load_uop.valid <= 1'b0;
    end else begin
      if (load_uop.valid && load_uop.ready) void'(load_q.pop_front());
      if (!(load_uop.valid && !load_uop.ready)) begin
        if (load_q.size() > ((load_uop.valid && load_uop.ready) ? 0 : 0) && ($urandom % 100) < p_issue) begin
          load_uop.valid <= 1'b1;
          load_uop.issue <= make_issue(load_q[0], 1'b0);
        end else begin
          load_uop.valid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      store_uop.valid <= 1'b0;
    end else begin
      if (store_uop.valid && store_uop.ready) void'(store_q.pop_front());
      if (!(store_uop.valid && !store_uop.ready)) begin
        if (store_q.size() != 0 && ($urandom % 100) < p_issue) begin
          store_uop.valid <= 1'b1;
          store_uop.issue <= make_issue(store_q[0], 1'b1);
        end else begin
          store_uop.valid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && load_uop.retire_valid) begin
      if (load_exp_tag.size() == 0) begin
        fail($sformatf("load retire of tag %0d with none expected", load_uop.retire_tag));
      end else begin
        automatic logic [TagW-1:0] t = load_exp_tag.pop_front();
        automatic err_e e = load_exp_err.pop_front();
        automatic bit any = load_exp_any.pop_front();
        if (t != load_uop.retire_tag)
          fail($sformatf("load retired tag %0d, expected %0d", load_uop.retire_tag, t));
        if (!any && e != load_uop.retire_err)
          fail($sformatf(
               "load tag %0d retired %s, expected %s", t, load_uop.retire_err.name(), e.name()));
      end
    end
    if (rst_n && store_uop.retire_valid) begin
      if (store_exp_tag.size() == 0) begin
        fail($sformatf("store retire of tag %0d with none expected", store_uop.retire_tag));
      end else begin
        automatic logic [TagW-1:0] t = store_exp_tag.pop_front();
        automatic err_e e = store_exp_err.pop_front();
        automatic bit any = store_exp_any.pop_front();
        if (t != store_uop.retire_tag)
          fail($sformatf("store retired tag %0d, expected %0d", store_uop.retire_tag, t));
        if (!any && e != store_uop.retire_err)
          fail($sformatf(
               "store tag %0d retired %s, expected %s", t, store_uop.retire_err.name(), e.name()));
      end
    end
  end

  // Load: fill memory with packed random coefficients, expect the rows
  typedef struct {
    int unsigned row;
    logic [RowW-1:0] data;
  } row_check_t;
  row_check_t row_checks[$];

  task automatic queue_load(int unsigned row, int unsigned first_row, int unsigned num_rows,
                            longint addr, bit any_err = 0);
    op_t op;
    coeff_t coeffs[$];
    for (int unsigned r = 0; r < num_rows; r++) begin
      row_check_t rc;
      rc.row = row + first_row + r;
      for (int l = 0; l < LANES; l++) begin
        coeff_t c = random_coeff();
        coeffs.push_back(c);
        rc.data[l*CoeffW+:CoeffW] = c;
      end
      if (!in_err(addr) && !any_err) row_checks.push_back(rc);
    end
    pack_into_mem(addr, coeffs);
    op.tag = next_tag++;
    op.row = row;
    op.first_row = first_row;
    op.num_rows = num_rows;
    op.addr = addr;
    load_exp_tag.push_back(op.tag);
    load_exp_err.push_back(in_err(addr) ? ERR_AXI_RD : ERR_NONE);
    load_exp_any.push_back(any_err);
    load_q.push_back(op);
  endtask

  // Store: fill scratchpad rows, expect the packed stream in memory
  typedef struct {
    longint addr;
    int unsigned k;
    coeff_t value;
  } mem_check_t;
  mem_check_t mem_checks[$];

  task automatic queue_store(int unsigned row, int unsigned first_row, int unsigned num_rows,
                             longint addr, bit any_err = 0);
    op_t op;
    for (int unsigned r = 0; r < num_rows; r++) begin
      logic [RowW-1:0] data;
      for (int l = 0; l < LANES; l++) begin
        mem_check_t mc;
        coeff_t c = random_coeff();
        data[l*CoeffW+:CoeffW] = c;
        mc.addr = addr;
        mc.k = r * LANES + l;
        mc.value = c;
        if (!in_err(addr) && !any_err) mem_checks.push_back(mc);
      end
      spad[row+first_row+r] = data;
    end
    op.tag = next_tag++;
    op.row = row;
    op.first_row = first_row;
    op.num_rows = num_rows;
    op.addr = addr;
    store_exp_tag.push_back(op.tag);
    store_exp_err.push_back(in_err(addr) ? ERR_AXI_WR : ERR_NONE);
    store_exp_any.push_back(any_err);
    store_q.push_back(op);
  endtask

  task automatic check_data();
    foreach (row_checks[i]) begin
      if (!spad.exists(row_checks[i].row)) begin
        fail($sformatf("row %0d never written", row_checks[i].row));
      end else if (spad[row_checks[i].row] !== row_checks[i].data) begin
        fail($sformatf(
             "row %0d: got %h want %h",
             row_checks[i].row,
             spad[row_checks[i].row],
             row_checks[i].data
             ));
      end
    end
    row_checks.delete();
    foreach (mem_checks[i]) begin
      coeff_t got = unpack_from_mem(mem_checks[i].addr, mem_checks[i].k);
      if (got !== mem_checks[i].value) begin
        fail($sformatf(
             "store at %h coefficient %0d: got %h want %h",
             mem_checks[i].addr,
             mem_checks[i].k,
             got,
             mem_checks[i].value
             ));
      end
    end
    mem_checks.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Control clients: ring and context reads, completion records
  // ---------------------------------------------------------------------------
  typedef struct {
    longint addr;
    int unsigned beats;
  } ctrl_t;
  ctrl_t ring_q[$];
  ctrl_t ctx_q[$];
  logic [AxiDataW-1:0] ring_exp[$];
  logic [AxiDataW-1:0] ctx_exp[$];
  bit ring_exp_last[$];
  bit ctx_exp_last[$];
  bit ring_exp_err[$];
  int unsigned p_rsp_ready = 100;
  int unsigned ctrl_beats = 0;

  task automatic queue_ring(longint addr, int unsigned beats);
    ctrl_t c;
    c.addr  = addr;
    c.beats = beats;
    for (int unsigned i = 0; i < beats; i++) begin
      ring_exp.push_back(mem_beat(addr + 64 * i));
      ring_exp_last.push_back(i == beats - 1);
      ring_exp_err.push_back(in_err(addr + 64 * i));
    end
    ring_q.push_back(c);
  endtask

  task automatic queue_ctx(longint addr, int unsigned beats);
    ctrl_t c;
    c.addr  = addr;
    c.beats = beats;
    for (int unsigned i = 0; i < beats; i++) begin
      ctx_exp.push_back(mem_beat(addr + 64 * i));
      ctx_exp_last.push_back(i == beats - 1);
    end
    ctx_q.push_back(c);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      ring_rd.req_valid <= 1'b0;
      ctx_rd.req_valid  <= 1'b0;
    end else begin
      if (ring_rd.req_valid && ring_rd.req_ready) void'(ring_q.pop_front());
      if (!(ring_rd.req_valid && !ring_rd.req_ready)) begin
        if (ring_q.size() != 0 && ($urandom % 4) == 0) begin
          ring_rd.req_valid <= 1'b1;
          ring_rd.req_addr  <= AxiAddrW'(ring_q[0].addr);
          ring_rd.req_beats <= 12'(ring_q[0].beats);
        end else begin
          ring_rd.req_valid <= 1'b0;
        end
      end
      if (ctx_rd.req_valid && ctx_rd.req_ready) void'(ctx_q.pop_front());
      if (!(ctx_rd.req_valid && !ctx_rd.req_ready)) begin
        if (ctx_q.size() != 0 && ($urandom % 4) == 0) begin
          ctx_rd.req_valid <= 1'b1;
          ctx_rd.req_addr  <= AxiAddrW'(ctx_q[0].addr);
          ctx_rd.req_beats <= 12'(ctx_q[0].beats);
        end else begin
          ctx_rd.req_valid <= 1'b0;
        end
      end
    end
    ring_rd.rsp_ready <= ($urandom % 100) < p_rsp_ready;
    ctx_rd.rsp_ready  <= ($urandom % 100) < p_rsp_ready;
  end

  always @(posedge clk) begin
    if (rst_n && ring_rd.rsp_valid && ring_rd.rsp_ready) begin
      ctrl_beats++;
      if (ring_exp.size() == 0) begin
        fail("ring response with no request");
      end else begin
        automatic logic [AxiDataW-1:0] d = ring_exp.pop_front();
        automatic bit l = ring_exp_last.pop_front();
        automatic bit e = ring_exp_err.pop_front();
        if (d !== ring_rd.rsp_data) fail("ring response data");
        if (l != ring_rd.rsp_last) fail("ring response last");
        if (e != ring_rd.rsp_error) fail("ring response error flag");
      end
    end
    if (rst_n && ctx_rd.rsp_valid && ctx_rd.rsp_ready) begin
      ctrl_beats++;
      if (ctx_exp.size() == 0) begin
        fail("context response with no request");
      end else begin
        automatic logic [AxiDataW-1:0] d = ctx_exp.pop_front();
        automatic bit l = ctx_exp_last.pop_front();
        if (d !== ctx_rd.rsp_data) fail("context response data");
        if (l != ctx_rd.rsp_last) fail("context response last");
      end
    end
  end

  typedef struct {
    longint addr;
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
  } rec_t;
  rec_t rec_q[$];
  rec_t rec_sent[$];
  int unsigned rec_rsp = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_wr.req_valid <= 1'b0;
    end else begin
      if (rec_wr.req_valid && rec_wr.req_ready) rec_sent.push_back(rec_q.pop_front());
      if (!(rec_wr.req_valid && !rec_wr.req_ready)) begin
        if (rec_q.size() != 0 && ($urandom % 8) == 0) begin
          rec_wr.req_valid <= 1'b1;
          rec_wr.req_addr  <= AxiAddrW'(rec_q[0].addr);
          rec_wr.req_data  <= rec_q[0].data;
          rec_wr.req_strb  <= rec_q[0].strb;
        end else begin
          rec_wr.req_valid <= 1'b0;
        end
      end
    end
    if (rst_n && rec_wr.rsp_valid) begin
      rec_t r;
      if (rec_sent.size() == 0) begin
        fail("record response with no record");
      end else begin
        logic [AxiDataW-1:0] got;
        r   = rec_sent.pop_front();
        got = mem_beat(r.addr);
        for (int k = 0; k < AxiStrbW; k++) begin
          if (r.strb[k] && got[8*k+:8] !== r.data[8*k+:8]) begin
            fail($sformatf("record at %h byte %0d not written", r.addr, k));
            break;
          end
        end
        if (rec_wr.rsp_error) fail("record response error");
      end
      rec_rsp++;
    end
  end

  task automatic queue_record(longint addr);
    rec_t r;
    r.addr = addr;
    for (int i = 0; i < AxiDataW; i += 32) r.data[i+:32] = $urandom;
    r.strb = {$urandom, $urandom};
    rec_q.push_back(r);
  endtask

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------
  task automatic wait_done(int unsigned limit = 400000);
    int unsigned waited = 0;
    while ((load_q.size() != 0 || store_q.size() != 0 || load_exp_tag.size() != 0
            || store_exp_tag.size() != 0 || ring_q.size() != 0 || ctx_q.size() != 0
            || ring_exp.size() != 0 || ctx_exp.size() != 0 || rec_q.size() != 0
            || rec_sent.size() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) fail("traffic did not finish");
    repeat (4) @(posedge clk);
  endtask

  task automatic all_ready();
    p_arready = 100;
    p_rvalid = 100;
    p_awready = 100;
    p_wready = 100;
    p_bvalid = 100;
    p_spad_wr = 100;
    p_spad_rd = 100;
    p_rsp_ready = 100;
    p_issue = 100;
  endtask

  task automatic random_ready();
    p_arready = 20 + $urandom % 81;
    p_rvalid = 20 + $urandom % 81;
    p_awready = 20 + $urandom % 81;
    p_wready = 20 + $urandom % 81;
    p_bvalid = 20 + $urandom % 81;
    p_spad_wr = 20 + $urandom % 81;
    p_spad_rd = 20 + $urandom % 81;
    p_rsp_ready = 20 + $urandom % 81;
    p_issue = 20 + $urandom % 81;
  endtask

  task automatic do_reset(int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  localparam int unsigned BlockRows = BlockCoeffs / LANES;
  localparam int unsigned LimbRows = 4096 / LANES;
  localparam int unsigned MinRows = 128 / LANES;
  localparam int unsigned LimbBytes = 4096 * 36 / 8;

  // Nothing may move on the mover's ports once a flush has ended and before
  // the next job starts
  bit quiet_window = 1'b0;

  always @(posedge clk) begin
    if (quiet_window && rst_n) begin
      if (spad_wr.req_valid) fail("scratchpad write after the flush ended");
      if (spad_rd.req_valid) fail("scratchpad read after the flush ended");
      if (arvalid || awvalid || wvalid) fail("memory request after the flush ended");
      if (load_uop.retire_valid || store_uop.retire_valid) fail("retire after the flush ended");
      if (load_uop.busy || store_uop.busy) fail("mover busy after the flush ended");
    end
  end

  // The sequencer drops every micro-op it has not issued. One offered in the
  // issue slot counts as issued and stays.
  task automatic drop_unissued();
    int unsigned keep_load = load_uop.valid ? 1 : 0;
    int unsigned keep_store = store_uop.valid ? 1 : 0;
    while (load_q.size() > keep_load) begin
      void'(load_q.pop_back());
      void'(load_exp_tag.pop_back());
      void'(load_exp_err.pop_back());
      void'(load_exp_any.pop_back());
    end
    while (store_q.size() > keep_store) begin
      void'(store_q.pop_back());
      void'(store_exp_tag.pop_back());
      void'(store_exp_err.pop_back());
      void'(store_exp_any.pop_back());
    end
  endtask

  // One stop per trial at a different point of mixed traffic, held until both
  // busy flags fall, then a clean load and store over the same rows and
  // addresses. Whatever a flushed micro-op left inside the mover would land
  // in those rows or beats.
  task automatic flush_sweep(int unsigned trials);
    int unsigned stop_reads = 0;
    int unsigned stop_unpack = 0;
    int unsigned stop_spad_reads = 0;
    int unsigned stop_pack = 0;
    int unsigned stop_buffered = 0;
    int unsigned stop_writes = 0;
    for (int unsigned trial = 0; trial < trials; trial++) begin
      int unsigned row_base = 13000 + 2000 * (trial % 3);
      longint addr_base = 64'hC0_0000 + 64'(trial) * 64'h2_0000;
      int unsigned loads = 1 + $urandom % 3;
      int unsigned stores = 1 + $urandom % 3;
      int unsigned held = 0;
      int unsigned rows;

      if (trial % 3 == 0) all_ready();
      else random_ready();
      rd_latency = 1 + $urandom % 150;
      wr_latency = 1 + $urandom % 150;

      for (int unsigned i = 0; i < loads; i++) begin
        queue_load(row_base + 200 * i, MinRows * ($urandom % 2), MinRows * (1 + $urandom % 8),
                   (trial % 5 == 4 && i == 0) ? ErrBase : addr_base + 64'h8000 * i, 1);
      end
      for (int unsigned i = 0; i < stores; i++) begin
        queue_store(row_base + 1000 + 200 * i, MinRows * ($urandom % 2),
                    MinRows * (1 + $urandom % 8),
                    (trial % 5 == 2 && i == 0) ? ErrBase + 64 * 9
                    : addr_base + 64'h1_0000 + 64'h8000 * i + 64 * ($urandom % 64),
                    1);
      end
      if (trial % 2 == 1) queue_record(64'hF0_0000 + 64 * trial);
      if (trial % 4 == 1) queue_ring(addr_base + 64 * ($urandom % 64), 1 + $urandom % 20);

      // Stop
      repeat ((trial * 37) % 700) @(posedge clk);
      @(negedge clk);
      load_uop.flush  = 1'b1;
      store_uop.flush = 1'b1;
      drop_unissued();
      if (dut.load_bursts != 0) stop_reads++;
      if (dut.u_unpack.fill != 0 || spad_wr.req_valid) stop_unpack++;
      if (dut.u_pack.reads_out != 0 || spad_rd.req_valid) stop_spad_reads++;
      if (dut.u_pack.fill != 0 || dut.u_pack.row_wr_ptr != dut.u_pack.row_rd_ptr) stop_pack++;
      if (dut.u_wr.buf_count != 0) stop_buffered++;
      if (dut.write_bursts != 0) stop_writes++;

      // Busy is read where the dispatcher reads it, and flush falls one cycle
      // after the cycle in which both flags are low
      do begin
        @(negedge clk);
        held++;
      end while ((load_uop.busy || store_uop.busy) && held < 20000);
      if (held >= 20000) fail($sformatf("trial %0d: mover stayed busy under the flush", trial));
      repeat (1 + $urandom % 3) @(negedge clk);
      load_uop.flush  = 1'b0;
      store_uop.flush = 1'b0;
      if (load_q.size() != 0 || store_q.size() != 0)
        fail($sformatf("trial %0d: a micro-op offered at the flush was not taken", trial));
      if (load_exp_tag.size() != 0 || store_exp_tag.size() != 0)
        fail($sformatf("trial %0d: micro-ops not retired by the end of the flush", trial));

      // Quiet until the next job, with the datapath clock stopped
      wait_done();
      if (reads_out != 0 || writes_out != 0)
        fail($sformatf("trial %0d: transactions left after the flush", trial));
      quiet_window = 1'b1;
      repeat (40) @(posedge clk);
      quiet_window = 1'b0;

      // Clean job
      rows = MinRows * (1 + $urandom % 4);
      queue_load(row_base, 0, rows, addr_base);
      queue_store(row_base + 1000, 0, rows, addr_base + 64'h1_0000);
      wait_done();
      check_data();
    end
    $display(
        "flush sweep: %0d stops, with load bursts out %0d, unpacker holding %0d, scratchpad reads out %0d, pack holding %0d, beats buffered %0d, writes out %0d",
        trials, stop_reads, stop_unpack, stop_spad_reads, stop_pack, stop_buffered, stop_writes);
    if (stop_reads == 0 || stop_unpack == 0 || stop_spad_reads == 0 || stop_pack == 0 || stop_buffered == 0
        || stop_writes == 0)
      fail("flush sweep missed a pipeline");
  endtask

  initial begin
    int unsigned start;
    int unsigned span;
    dp_extra = 1'b0;
    awready = 0;
    wready = 0;
    arready = 0;
    rvalid = 0;
    bvalid = 0;
    load_uop.flush = 1'b0;
    store_uop.flush = 1'b0;
    spad_rd.rsp_valid = 1'b0;

    // Cold reset, longer than the cold-reset window
    do_reset(40);
    repeat (DrainCycles + 20) @(posedge clk);

    // Whole limb in and out, with a 4 KiB split in the middle of a burst
    queue_load(0, 0, LimbRows, 64'h1_0000 + 64 * 50);
    wait_done();
    queue_store(1000, 0, LimbRows, 64'h2_0000 + 64 * 60);
    wait_done();
    check_data();

    // Row ranges and the smallest legal size
    queue_load(2000, MinRows, MinRows, 64'h3_0000);
    queue_load(2000, 3 * MinRows, 2 * MinRows, 64'h3_1000 - 64 * 3);
    queue_store(3000, MinRows, MinRows, 64'h3_2000 + 64 * 63);
    wait_done();
    check_data();

    // Block loads back to back against a 200-cycle memory
    rd_latency = 200;
    r_valid_cycles = 0;
    max_reads_out = 0;
    for (int i = 0; i < 8; i++)
    queue_load(4000 + i * BlockRows, 0, BlockRows, 64'h10_0000 + i * 64'h4800);
    @(posedge clk);
    start = cycle;
    wait_done();
    span = cycle - start;
    check_data();
    $display("block loads: %0d beats in %0d cycles, R valid %0d%%, %0d reads outstanding at most",
             8 * 288, span, 100 * r_valid_cycles / span, max_reads_out);
    if (max_reads_out != MaxReadBursts)
      fail($sformatf("reached %0d outstanding reads", max_reads_out));
    if (LANES >= 32 && 100 * r_valid_cycles < 90 * (span - 250)) fail("R channel below 90% valid");
    rd_latency = 20;

    // Stores against a slow write response
    wr_latency = 1000;
    max_writes_out = 0;
    for (int i = 0; i < 4; i++)
    queue_store(5000 + i * BlockRows, 0, BlockRows, 64'h20_0000 + i * 64'h4800);
    wait_done();
    check_data();
    if (max_writes_out != MaxWriteBursts)
      fail($sformatf("reached %0d outstanding writes", max_writes_out));
    wr_latency = 10;

    // Backpressure everywhere, with control reads and records interleaved
    for (int round = 0; round < 6; round++) begin
      random_ready();
      for (int i = 0; i < 3; i++) begin
        queue_load(6000 + 100 * i, MinRows * ($urandom % 3), MinRows * (1 + $urandom % 4),
                   64'h30_0000 + round * 64'h1_0000 + i * 64'h3000 + 64 * ($urandom % 64));
        queue_store(7000 + 100 * i, MinRows * ($urandom % 3), MinRows * (1 + $urandom % 4),
                    64'h38_0000 + round * 64'h1_0000 + i * 64'h3000 + 64 * ($urandom % 64));
        queue_ring(64'h1_0000 + 64 * ($urandom % 200), 1 + $urandom % 40);
        queue_ctx(64'h10_0000 + 64 * ($urandom % 200), 1 + $urandom % 40);
        queue_record(64'h50_0000 + 64 * i + round * 4096);
      end
      wait_done();
      check_data();
    end
    all_ready();

    // Error responses end the micro-op with an error, the next one is clean
    queue_load(8000, 0, BlockRows, ErrBase);
    queue_store(8100, 0, MinRows, ErrBase + 64 * 9);
    queue_ring(ErrBase, 3);
    queue_load(8200, 0, MinRows, 64'h60_0000);
    queue_store(8300, 0, MinRows, 64'h61_0000);
    wait_done();
    check_data();

    // Flush with bursts in flight: every micro-op retires exactly once
    rd_latency = 100;
    wr_latency = 100;
    p_wready   = 50;
    for (int i = 0; i < 3; i++) begin
      queue_load(9000 + i * BlockRows, 0, BlockRows, 64'h70_0000 + i * 64'h4800, 1);
      queue_store(9500 + i * BlockRows, 0, BlockRows, 64'h78_0000 + i * 64'h4800, 1);
    end
    repeat (150) @(posedge clk);
    load_uop.flush  <= 1'b1;
    store_uop.flush <= 1'b1;
    @(posedge clk);
    load_uop.flush  <= 1'b0;
    store_uop.flush <= 1'b0;
    // Micro-ops not yet issued are dropped by the sequencer on a flush
    while (load_q.size() != 0) begin
      void'(load_q.pop_back());
      void'(load_exp_tag.pop_back());
      void'(load_exp_err.pop_back());
      void'(load_exp_any.pop_back());
    end
    while (store_q.size() != 0) begin
      void'(store_q.pop_back());
      void'(store_exp_tag.pop_back());
      void'(store_exp_err.pop_back());
      void'(store_exp_any.pop_back());
    end
    wait_done();
    repeat (300) @(posedge clk);
    if (pwr.mem_active) fail("mover still active after the flush");
    if (reads_out != 0 || writes_out != 0) fail("transactions left after the flush");

    // Flush held as the sequencer holds it, until both busy flags fall
    for (int i = 0; i < 3; i++) begin
      queue_load(9000 + i * BlockRows, 0, BlockRows, 64'h70_0000 + i * 64'h4800, 1);
      queue_store(9500 + i * BlockRows, 0, BlockRows, 64'h78_0000 + i * 64'h4800, 1);
    end
    repeat (150) @(posedge clk);
    load_uop.flush  <= 1'b1;
    store_uop.flush <= 1'b1;
    @(posedge clk);
    begin
      int unsigned held = 0;
      while ((load_uop.busy || store_uop.busy) && held < 20000) begin
        @(posedge clk);
        held++;
      end
      if (held >= 20000) fail("mover stayed busy under a held flush");
    end
    load_uop.flush  <= 1'b0;
    store_uop.flush <= 1'b0;
    while (load_q.size() != 0) begin
      void'(load_q.pop_back());
      void'(load_exp_tag.pop_back());
      void'(load_exp_err.pop_back());
      void'(load_exp_any.pop_back());
    end
    while (store_q.size() != 0) begin
      void'(store_q.pop_back());
      void'(store_exp_tag.pop_back());
      void'(store_exp_err.pop_back());
      void'(store_exp_any.pop_back());
    end
    wait_done();
    repeat (300) @(posedge clk);
    if (pwr.mem_active) fail("mover still active after the held flush");
    if (reads_out != 0 || writes_out != 0) fail("transactions left after the held flush");

    // A micro-op still offered while the flush is held was issued before it, so it must
    // be taken and retired with no burst of its own
    all_ready();
    rd_latency = 400;
    wr_latency = 400;
    for (int i = 0; i < 6; i++) begin
      queue_load(9000 + (i % 3) * BlockRows, 0, BlockRows, 64'h70_0000 + i * 64'h4800, 1);
      queue_store(9500 + (i % 3) * BlockRows, 0, BlockRows, 64'h78_0000 + i * 64'h4800, 1);
    end
    repeat (60) @(posedge clk);
    if (load_q.size() == 0 || store_q.size() == 0) fail("no micro-op left to offer at the flush");
    load_uop.flush  <= 1'b1;
    store_uop.flush <= 1'b1;
    begin
      op_t offered[$];
      int unsigned first_burst = burst_addrs.size();
      int unsigned held = 0;
      foreach (load_q[i]) offered.push_back(load_q[i]);
      foreach (store_q[i]) offered.push_back(store_q[i]);
      @(posedge clk);
      while ((load_uop.busy || store_uop.busy || load_q.size() != 0 || store_q.size() != 0) &&
             held < 20000) begin
        @(posedge clk);
        held++;
      end
      if (held >= 20000) fail("micro-ops offered during a held flush were not taken");
      for (int b = first_burst; b < burst_addrs.size(); b++) begin
        foreach (offered[i]) begin
          if (burst_addrs[b] >= offered[i].addr &&
              burst_addrs[b] < offered[i].addr + 64 * 9 * offered[i].num_rows * LANES / 128)
            fail($sformatf("burst at %h for a micro-op taken during the flush", burst_addrs[b]));
        end
      end
    end
    load_uop.flush  <= 1'b0;
    store_uop.flush <= 1'b0;
    wait_done();
    repeat (300) @(posedge clk);
    if (reads_out != 0 || writes_out != 0) fail("transactions left after the offered micro-ops");

    all_ready();
    rd_latency = 20;
    wr_latency = 10;
    queue_load(9800, 0, MinRows * 2, 64'h7F_0000);
    queue_store(9900, 0, MinRows * 2, 64'h7F_8000);
    wait_done();
    check_data();

    // Engine-only reset in mid-traffic; the memory model keeps its transactions
    begin
      bit cut;
      cut = 0;
      for (int attempt = 0; attempt < 6 && !cut; attempt++) begin
        rd_latency = 60;
        wr_latency = 40;
        p_wready   = 30;
        for (int i = 0; i < 2; i++) begin
          queue_load(10000 + i * BlockRows, 0, BlockRows, 64'h80_0000 + i * 64'h4800, 1);
          queue_store(10500 + i * BlockRows, 0, BlockRows, 64'h88_0000 + i * 64'h4800, 1);
        end
        queue_ring(64'h1_0000, 20);
        repeat (250 + $urandom % 200) @(posedge clk);
        cut = dut.u_wr.burst_active && dut.u_wr.burst_left != 0;
        rst_n <= 1'b0;
        // Expectations go only once the reset is seen, so a beat taken at this
        // edge still finds its entry
        @(posedge clk);
        load_q.delete();
        store_q.delete();
        load_exp_tag.delete();
        load_exp_err.delete();
        load_exp_any.delete();
        store_exp_tag.delete();
        store_exp_err.delete();
        store_exp_any.delete();
        ring_q.delete();
        ring_exp.delete();
        ring_exp_last.delete();
        ring_exp_err.delete();
        row_checks.delete();
        mem_checks.delete();
        repeat (2 + $urandom % 10) @(posedge clk);
        rst_n <= 1'b1;
        p_wready = 100;
        // An access in the first cycle after reset waits out the drain
        queue_load(11000, 0, MinRows * 2, 64'h90_0000);
        queue_store(11100, 0, MinRows * 2, 64'h91_0000);
        queue_ctx(64'h10_0000, 5);
        wait_done();
        check_data();
        if (reads_out != 0 || writes_out != 0)
          fail("memory model left with transactions after reset");
      end
      if (!cut) fail("no reset landed inside a write burst");
    end
    rd_latency = 20;
    wr_latency = 10;

    // Stops at many points of mixed traffic
    dp_extra   = 1'b0;
    flush_sweep(48);
    all_ready();
    rd_latency = 20;
    wr_latency = 10;

    // Gated datapath clock kept running: same results
    dp_extra   = 1'b1;
    queue_load(12000, 0, LimbRows, 64'hA0_0000);
    queue_store(12000, 0, LimbRows, 64'hA8_0000);
    wait_done();
    check_data();

    if (stray_w_beats != 0) fail("W beats left without a burst");
    if (errors == 0) begin
      $display("PASS tb_dma LANES=%0d", LANES);
    end else begin
      $error("FAIL tb_dma: %0d errors", errors);
    end
    $finish;
  end

  // Every W beat belongs to a burst once traffic is done
  always @(posedge clk) begin
    if (aw_q.size() == 0 && w_data_q.size() != 0 && !wvalid && !dut.u_wr.burst_active && rst_n) begin
      stray_w_beats = w_data_q.size();
    end
  end

  initial begin
    #100ms;
    $error("timeout");
    $finish;
  end

endmodule
