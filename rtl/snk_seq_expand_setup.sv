// Job setup of the expander. We walk the control reads of one job in a fixed
// order (context header, input headers, prime table, key directory, key
// headers, first weight header, conversion directory and level constants),
// fill the prime table, the key directory RAM and the constant RAM, and derive
// the job shape that the plan and the sub-expanders use. A layer stops after
// the prime table, and each of its calls then runs the walk again from the
// key directory with its own slice, level and addresses. A failed check ends
// the walk at the next read boundary with its code.
module snk_seq_expand_setup
  import snk_pkg::*;
  import snk_seq_expand_pkg::*;
#(
    parameter int unsigned LANES = DefaultLanes,
    parameter int unsigned MAX_LOG_N = DefaultMaxLogN,
    parameter int unsigned MAX_LIMBS = DefaultMaxLimbs
) (
    input logic clk,
    input logic rst_n,

    input  logic             start,
    // Tag, workspace and mask fields belong to other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [DescW-1:0] desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             stop,
    output logic             done,
    output err_e             error,

    // One call of a layer, and the Galois element the walker expects of each entry
    input  logic                call_start,
    input  call_t               call,
    output logic                expect_request,
    output logic  [DirIdxW-1:0] expect_index,
    input  logic                expect_valid,
    input  logic  [GaloisW-1:0] expect_galois,

    output job_cfg_t                 job_cfg,
    output logic     [LogScaleW-1:0] in_log_scale,
    output logic     [LogScaleW-1:0] weight_log_scale,
    output logic     [LogScaleW-1:0] level_log_q,
    output logic     [LogScaleW-1:0] below_log_q,

    snk_mem_rd_if.client rd,

    // Prime table of the core
    output logic                   prime_we,
    output logic   [PrimeIdxW-1:0] prime_idx,
    output prime_t                 prime_data,

    // Level constants
    output logic                 const_we,
    output logic [PrimeIdxW-1:0] const_idx,
    output logic [   ConstW-1:0] const_wdata,

    // Key directory
    output logic                     dir_en,
    output logic                     dir_we,
    output logic       [DirIdxW-1:0] dir_idx,
    output dir_entry_t               dir_wdata,
    input  dir_entry_t               dir_rdata
);

  localparam int unsigned LogLanes = $clog2(LANES);

  // Descriptor fields of ROTSUM and MUL
  logic [         7:0] opcode;
  logic                rescale_flag;
  logic [        15:0] desc_rotations;
  logic [        15:0] desc_outputs;
  logic [        31:0] out_stride;
  logic [        31:0] weight_stride;
  logic [AxiAddrW-1:0] ctx_addr;
  logic [AxiAddrW-1:0] keydir_addr;
  logic [AxiAddrW-1:0] ct_in_addr;
  logic [AxiAddrW-1:0] ct_out_addr;
  logic [AxiAddrW-1:0] weight_addr;
  logic [AxiAddrW-1:0] ct_b_addr;

  logic                layer;
  logic                mul;

  assign opcode = desc[DescOpcode+:8];
  assign layer = (opcode == DescOpConv);
  assign rescale_flag = desc[DescFlagRescale];
  assign desc_rotations = desc[DescRotations+:16];
  assign desc_outputs = desc[DescOutputs+:16];
  assign out_stride = desc[DescOutStride+:32];
  assign weight_stride = desc[DescWStride+:32];
  assign ctx_addr = desc[DescCtx+:AxiAddrW];
  assign keydir_addr = desc[DescKeydir+:AxiAddrW];
  assign ct_in_addr = desc[DescCtIn+:AxiAddrW];
  assign ct_out_addr = desc[DescCtOut+:AxiAddrW];
  assign weight_addr = desc[DescWeight+:AxiAddrW];
  assign ct_b_addr = desc[DescCtB+:AxiAddrW];
  assign mul = (opcode == DescOpMul);

  su_state_e                state;
  job_cfg_t                 cfg;
  logic      [  CountW-1:0] count;
  logic      [         1:0] sub;
  logic      [         1:0] phase;
  logic      [         1:0] dir_phase;
  logic      [ GaloisW-1:0] expected;
  logic      [ GaloisW-1:0] key_galois;
  logic      [  CountW-1:0] dnum;
  logic      [  CountW-1:0] num_primes;
  logic      [  CountW-1:0] a_limbs;
  logic      [  CountW-1:0] b_limbs;
  logic      [AxiAddrW-1:0] levels_addr;
  logic      [AxiAddrW-1:0] conv_dir_addr;
  logic      [AxiAddrW-1:0] conv_level_addr;
  logic      [AxiAddrW-1:0] const_level_addr;
  logic      [AxiAddrW-1:0] read_addr;
  logic      [        11:0] read_beats;
  logic                     stopping;

  logic                     rsp_fire;
  logic                     beat_done;
  logic                     read_done;

  // Reads of several entries a beat take one beat a request and hold it while
  // its entries are written, so read data is never left waiting on the bus
  logic                     multi;
  logic                     held;
  logic      [AxiDataW-1:0] beat_buf;
  logic                     entry_valid;
  logic      [AxiDataW-1:0] entry_data;
  logic      [        31:0] conv_words;
  logic                     beat_end;
  logic                     multi_done;

  assign multi = (state == SuDirRsp) || (state == SuConvRsp) || (state == SuConstRsp);
  assign rsp_fire = rd.rsp_valid && rd.rsp_ready;
  assign read_done = rsp_fire && rd.rsp_last && !multi;
  assign entry_valid = held;
  assign entry_data = beat_buf;
  assign beat_end = multi && held && beat_done;
  assign multi_done = beat_end && (12'(count) == read_beats - 1'b1);

  // Entries within a beat: four directory entries, four conversion entries, two constant sets
  logic [CountW-1:0] entry;
  logic [CountW-1:0] dir_entry_index;
  logic [CountW-1:0] conv_entry;
  logic [CountW-1:0] const_entry;

  assign entry = CountW'({count, 2'b00}) + CountW'(sub);
  assign dir_entry_index = entry - CountW'(dir_phase);
  assign conv_entry = entry - CountW'(phase);
  assign const_entry = CountW'({count, 1'b0}) + CountW'(sub[0]) - CountW'(phase[0]);

  always_comb begin
    case (state)
      SuDirRsp, SuConvRsp: beat_done = (sub == 2'd3);
      SuConstRsp: beat_done = sub[0];
      default: beat_done = 1'b1;
    endcase
  end

  // Control reads
  logic read_request;

  always_comb begin
    case (state)
      SuCtxReq, SuCtReq, SuCtBReq, SuPrimeReq, SuDirReq, SuKeyReq, SuWeightReq, SuConvReq,
          SuConstReq:
      read_request = 1'b1;
      default: read_request = 1'b0;
    endcase
  end

  logic multi_request;

  assign multi_request = (state == SuDirReq) || (state == SuConvReq) || (state == SuConstReq);
  assign rd.req_valid = read_request;
  assign rd.req_addr = multi_request ? read_addr + (AxiAddrW'(count) << 6) : read_addr;
  assign rd.req_beats = multi_request ? 12'd1 : read_beats;
  assign rd.rsp_ready = (state == SuCtxRsp) || (state == SuCtRsp) || (state == SuCtBRsp) ||
      (state == SuPrimeRsp) ||
      (multi && !held) || (state == SuKeyRsp) || (state == SuWeightRsp);

  // Prime table fill
  assign prime_we = (state == SuPrimeRsp) && rsp_fire;
  assign prime_idx = PrimeIdxW'(count);
  assign prime_data.q = rd.rsp_data[PrimeQ+:CoeffW];
  assign prime_data.mu = rd.rsp_data[PrimeMu+:MuW];
  assign prime_data.psi = rd.rsp_data[PrimePsi+:CoeffW];
  assign prime_data.psi_inv = rd.rsp_data[PrimePsiInv+:CoeffW];
  assign prime_data.n_inv = rd.rsp_data[PrimeNInv+:CoeffW];

  // Level constants, two primes a beat
  assign const_we = (state == SuConstRsp) && entry_valid && (const_entry < num_primes) &&
      !(count == '0 && sub[0] < phase[0]);
  assign const_idx = PrimeIdxW'(const_entry);
  for (genvar w = 0; w < ConstFields; w++) begin : g_const_word
    assign const_wdata[w*CoeffW+:CoeffW] = entry_data[LevelEntryW*sub[0]+LevelWordW*w+:CoeffW];
  end

  // Key directory, written from its beats and read back for the key header checks
  logic [31:0] dir_galois_raw;
  logic        dir_relin;

  assign dir_galois_raw = entry_data[KeydirEntryW*sub+KeydirGalois+:32];
  assign dir_relin = entry_data[KeydirEntryW*sub+KeydirFlagRelin];
  assign conv_words = entry_data[ConvEntryW*sub+ConvWords+:32];
  assign dir_en = ((state == SuDirRsp) && entry_valid && dir_entry_index < cfg.rotations) ||
      (state == SuKeyFetch) || (state == SuDirFill);
  assign dir_we = (state == SuDirRsp) || (state == SuDirFill);
  assign dir_idx = DirIdxW'((state == SuDirRsp) ? dir_entry_index : count);
  assign dir_wdata.galois = (state == SuDirFill) ? GaloisW'(1) : GaloisW'(dir_galois_raw);
  assign dir_wdata.key_addr = (state == SuDirFill) ? '0 : entry_data[KeydirEntryW*sub+KeydirKey+:AxiAddrW];

  // Expected element of the entry about to be checked
  assign expect_request = (state == SuExpect);
  assign expect_index = DirIdxW'(count);

  // Context header fields
  logic [7:0] ctx_log_n;
  logic [7:0] ctx_top;
  logic [7:0] ctx_special;
  logic [7:0] ctx_dnum;
  logic [7:0] ctx_alpha;
  logic [8:0] ctx_num_q;
  logic       ctx_bad;

  assign ctx_log_n = rd.rsp_data[CtxLogN+:8];
  assign ctx_top = rd.rsp_data[CtxTop+:8];
  assign ctx_special = rd.rsp_data[CtxSpecial+:8];
  assign ctx_dnum = rd.rsp_data[CtxDnum+:8];
  assign ctx_alpha = rd.rsp_data[CtxAlpha+:8];
  assign ctx_num_q = 9'(ctx_top) + 9'd1;

  // Input header fields
  logic [          7:0] ct_level;
  logic [LogScaleW-1:0] ct_scale;

  assign ct_level = rd.rsp_data[CtLevel+:8];
  assign ct_scale = rd.rsp_data[CtScale+:LogScaleW];

  // Header checks
  err_e next_error;

  snk_seq_expand_check #(
      .MAX_LOG_N(MAX_LOG_N),
      .MAX_LIMBS(MAX_LIMBS)
  ) u_check (
      .state            (state),
      .rsp_fire         (rsp_fire),
      .rsp_error        (rd.rsp_error),
      .layer            (layer),
      .log_n            (cfg.log_n),
      .num_q_top        (cfg.num_q_top),
      .level            (cfg.level),
      .num_q            (cfg.num_q),
      .num_special      (cfg.num_special),
      .rotations        (cfg.rotations),
      .rescale          (cfg.rescale),
      .mul              (cfg.mul),
      .square           (cfg.square),
      .after            (cfg.after),
      .ctx_log_n        (ctx_log_n),
      .ctx_special      (ctx_special),
      .ctx_dnum         (ctx_dnum),
      .ctx_alpha        (ctx_alpha),
      .ctx_num_q        (ctx_num_q),
      .ctx_bad          (ctx_bad),
      .ct_log_n         (rd.rsp_data[CtLogN+:8]),
      .ct_level         (ct_level),
      .key_header_galois(rd.rsp_data[KeyGalois+:32]),
      .key_header_relin (rd.rsp_data[KeyFlagRelin]),
      .weight_log_n     (rd.rsp_data[PtLogN+:8]),
      .weight_q_limbs   (rd.rsp_data[PtQLimbs+:8]),
      .weight_p_limbs   (rd.rsp_data[PtPLimbs+:8]),
      .entry_valid      (entry_valid),
      .dir_entry_index  (dir_entry_index),
      .dir_galois_raw   (dir_galois_raw),
      .dir_relin        (dir_relin),
      .key_galois       (key_galois),
      .next_error       (next_error)
  );

  // A failed check or a stop ends the walk once the read in progress is complete
  logic cut_short;

  assign cut_short = (read_done || beat_end || (multi && rsp_fire && rd.rsp_error)) &&
      (stop || stopping || error != ERR_NONE || next_error != ERR_NONE);

  // Job sizes, after the constants
  logic sizes_start;
  logic sizes_done;

  assign sizes_start = (state == SuConstRsp) && multi_done && !cut_short;

  snk_seq_expand_sizes u_sizes (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (sizes_start),
      .done      (sizes_done),
      .num_primes(num_primes),
      .a_limbs   (a_limbs),
      .b_limbs   (b_limbs),
      .walk_cfg  (cfg),
      .cfg       (job_cfg)
  );

  // Walk
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SuIdle;
      cfg <= '0;
      error <= ERR_NONE;
      done <= 1'b0;
      count <= '0;
      sub <= '0;
      phase <= '0;
      dnum <= '0;
      num_primes <= '0;
      a_limbs <= '0;
      b_limbs <= '0;
      levels_addr <= '0;
      conv_dir_addr <= '0;
      conv_level_addr <= '0;
      const_level_addr <= '0;
      read_addr <= '0;
      read_beats <= '0;
      stopping <= 1'b0;
      in_log_scale <= '0;
      weight_log_scale <= '0;
      level_log_q <= '0;
      below_log_q <= '0;
      held <= 1'b0;
      beat_buf <= '0;
      dir_phase <= '0;
      expected <= '0;
      key_galois <= '0;
    end else begin
      done <= 1'b0;
      if (stop && state != SuIdle) begin
        stopping <= 1'b1;
      end
      if (next_error != ERR_NONE && error == ERR_NONE) begin
        error <= next_error;
      end

      // Sub-steps of a multi-entry beat
      if (multi && rsp_fire) begin
        held <= 1'b1;
        beat_buf <= rd.rsp_data;
        sub <= '0;
      end
      if (held && !beat_done) begin
        sub <= sub + 1'b1;
      end
      if (beat_end) begin
        held <= 1'b0;
        sub  <= '0;
      end

      // The prime table follows the input headers, and SuCtRsp turns to B first for a MUL
      if (read_done && (state == SuCtRsp || state == SuCtBRsp)) begin
        count <= '0;
        read_addr <= ctx_addr + AxiAddrW'(HeaderBytes);
        read_beats <= 12'(num_primes);
        state <= SuPrimeReq;
      end

      case (state)
        SuIdle: begin
          if (start) begin
            error <= ERR_NONE;
            stopping <= 1'b0;
            state <= SuCheck;
          end else if (call_start) begin
            error <= ERR_NONE;
            stopping <= 1'b0;
            cfg.rotations <= call.rotations;
            cfg.outputs <= call.outputs;
            cfg.after <= (call.outputs > call.rotations);
            cfg.inner_outputs <= (call.outputs > call.rotations) ? call.rotations : call.outputs;
            cfg.keyed_mask <= '0;
            cfg.has_keyed <= 1'b0;
            cfg.rescale <= call.rescale;
            cfg.unit_weight <= call.unit_weight;
            cfg.level <= call.level;
            cfg.num_q <= call.level + 1'b1;
            cfg.ct_in_addr <= call.ct_in_addr;
            cfg.ct_out_addr <= call.ct_out_addr;
            cfg.weight_addr <= call.weight_addr;
            cfg.out_stride <= call.out_stride;
            cfg.weight_rot_stride <= call.weight_stride;
            cfg.ws_in <= call.ws_in;
            cfg.ws_out <= call.ws_out;
            cfg.ws_out_streamed <= call.ws_out_streamed;
            count <= '0;
            dir_phase <= call.dir_base[1:0];
            read_addr <= (keydir_addr + (AxiAddrW'(call.dir_base) << 4)) & ~AxiAddrW'(63);
            read_beats <= 12'((16'(call.dir_base[1:0]) + 16'(call.rotations) + 16'd3) >> 2);
            state <= SuLevel;
          end
        end

        // A layer takes its calls from the walker, so only a rotation sum is checked here
        SuCheck: begin
          cfg.rotations <= CountW'(desc_rotations);
          cfg.outputs <= CountW'(desc_outputs);
          cfg.after <= (desc_outputs > desc_rotations);
          cfg.inner_outputs <= (desc_outputs > desc_rotations) ? CountW'(desc_rotations) :
              CountW'(desc_outputs);
          cfg.keyed_mask <= '0;
          cfg.rescale <= rescale_flag && !layer;
          cfg.unit_weight <= 1'b0;
          cfg.mul <= 1'b0;
          cfg.square <= 1'b0;
          cfg.ct_b_addr <= ct_b_addr;
          cfg.ws_in <= '0;
          cfg.ws_out <= '0;
          cfg.ws_out_streamed <= '0;
          dir_phase <= '0;

          cfg.ct_in_addr <= ct_in_addr;
          cfg.ct_out_addr <= ct_out_addr;
          cfg.weight_addr <= weight_addr;
          cfg.out_stride <= AxiAddrW'(out_stride);
          cfg.weight_rot_stride <= AxiAddrW'(weight_stride);
          read_addr <= ctx_addr;
          read_beats <= 12'd1;
          state <= SuCtxReq;

          // A MUL is one call with a single term of unit weight
          if (mul) begin
            cfg.rotations <= CountW'(1);
            cfg.outputs <= CountW'(1);
            cfg.after <= 1'b0;
            cfg.inner_outputs <= CountW'(1);
            cfg.unit_weight <= 1'b1;
            cfg.mul <= 1'b1;
            cfg.square <= (ct_b_addr == ct_in_addr);
            cfg.weight_addr <= '0;
            cfg.out_stride <= '0;
            cfg.weight_rot_stride <= '0;
          end

          if ((opcode != DescOpRotSum && !layer && !mul) || (!layer && !mul &&
              (desc_rotations == '0 || desc_rotations > 16'(MaxRotations) ||
              desc_outputs == '0 || desc_outputs > 16'(MaxOutputs)))) begin
            error <= ERR_DESC;
            state <= SuDone;
          end
        end

        SuCtxReq: if (rd.req_ready) state <= SuCtxRsp;

        SuCtxRsp: begin
          if (rsp_fire) begin
            cfg.log_n <= LogNW'(ctx_log_n);
            cfg.log_slot_rows <= LogNW'(ctx_log_n) - LogNW'(LogLanes);
            cfg.log_blocks <= LogNW'(ctx_log_n) - LogNW'(LogBlockCoeffs);
            cfg.log_block_rows <= LogNW'(LogBlockCoeffs - LogLanes);
            cfg.num_q_top <= CountW'(ctx_num_q);
            cfg.num_special <= CountW'(ctx_special);
            cfg.alpha <= CountW'(ctx_alpha);
            dnum <= CountW'(ctx_dnum);
            num_primes <= CountW'(ctx_num_q + 9'(ctx_special));
            levels_addr <= ctx_addr + AxiAddrW'(HeaderBytes) +
                (AxiAddrW'(ctx_num_q + 9'(ctx_special)) << 6);
          end
          if (read_done) begin
            read_addr <= ct_in_addr;
            read_beats <= 12'd1;
            state <= (ctx_bad || error != ERR_NONE) ? SuDone : SuCtReq;
          end
        end

        SuCtReq: if (rd.req_ready) state <= SuCtRsp;

        SuCtRsp: begin
          if (rsp_fire) begin
            cfg.level <= CountW'(rd.rsp_data[CtLevel+:8]);
            cfg.num_q <= CountW'(rd.rsp_data[CtLevel+:8]) + 1'b1;
            in_log_scale <= (cfg.mul && cfg.square) ? ct_scale << 1 : ct_scale;
            a_limbs <= CountW'(ct_level) + 1'b1;
            b_limbs <= CountW'(ct_level) + 1'b1;
          end
          if (read_done) begin
            conv_dir_addr <= levels_addr + ((AxiAddrW'(cfg.num_q_top) * AxiAddrW'(num_primes)) << 5);
            if (cfg.mul && !cfg.square) begin
              read_addr <= cfg.ct_b_addr;
              read_beats <= 12'd1;
              state <= SuCtBReq;
            end
          end
        end

        // B of a MUL, whose job level is the lower of the two
        SuCtBReq: if (rd.req_ready) state <= SuCtBRsp;

        SuCtBRsp: begin
          if (rsp_fire) begin
            if (CountW'(ct_level) < cfg.level) begin
              cfg.level <= CountW'(ct_level);
              cfg.num_q <= CountW'(ct_level) + 1'b1;
            end
            in_log_scale <= in_log_scale + ct_scale;
            b_limbs <= CountW'(ct_level) + 1'b1;
          end
        end

        SuPrimeReq: begin
          conv_dir_addr <= (conv_dir_addr + AxiAddrW'(63)) & ~AxiAddrW'(63);
          if (rd.req_ready) state <= SuPrimeRsp;
        end

        SuPrimeRsp: begin
          if (rsp_fire) begin
            count <= count + 1'b1;
            if (count == cfg.level) begin
              level_log_q <= rd.rsp_data[PrimeLog2Q+:LogScaleW];
            end
            if (count + 1'b1 == cfg.level) begin
              below_log_q <= rd.rsp_data[PrimeLog2Q+:LogScaleW];
            end
          end
          if (read_done) begin
            count <= '0;
            read_addr <= keydir_addr;
            read_beats <= 12'((16'(cfg.rotations) + 16'd3) >> 2);
            cfg.has_keyed <= 1'b0;
            state <= layer ? SuDone : SuLevel;
          end
        end

        // Entries of the level in the conversion directory and the constants
        SuLevel: begin
          conv_level_addr <= conv_dir_addr +
              ((AxiAddrW'(cfg.level) * AxiAddrW'(dnum + CountW'(2))) << 4);
          const_level_addr <= levels_addr + ((AxiAddrW'(cfg.level) * AxiAddrW'(num_primes)) << 5);
          state <= (layer && call.identity) ? SuDirFill : SuDirReq;
        end

        // A call with only a rotation by 0 has no directory entry of its own
        SuDirFill: begin
          cfg.unit_weight <= 1'b1;
          state <= SuConvStart;
        end

        SuDirReq: begin
          if (rd.req_ready) state <= SuDirRsp;
        end

        // Rotation sums expect each entry as it stands, so only its range is checked
        SuDirRsp: begin
          if (entry_valid && dir_entry_index < cfg.rotations &&
              (dir_galois_raw != 32'd1 || cfg.mul)) begin
            if (!cfg.has_keyed) begin
              cfg.first_keyed <= dir_entry_index;
            end
            cfg.has_keyed <= 1'b1;
            cfg.last_keyed <= dir_entry_index;
            cfg.keyed_mask[DirIdxW'(dir_entry_index)] <= 1'b1;
          end
          if (beat_end) begin
            count <= count + 1'b1;
            state <= SuDirReq;
          end
          if (multi_done) begin
            count <= '0;
            state <= layer ? SuExpect : SuKeyFetch;
          end
        end

        SuExpect: begin
          if (expect_valid) begin
            expected <= expect_galois;
            state <= SuKeyFetch;
          end
        end

        SuKeyFetch: state <= SuKeyCheck;

        SuKeyCheck: begin
          key_galois <= dir_rdata.galois;
          read_addr  <= dir_rdata.key_addr;
          read_beats <= 12'd1;
          if (layer && dir_rdata.galois != expected) begin
            error <= ERR_KEYDIR;
            state <= SuDone;
          end else if (dir_rdata.galois != GaloisW'(1) || cfg.mul) begin
            state <= SuKeyReq;
          end else if (count == cfg.rotations - 1'b1) begin
            read_addr <= cfg.weight_addr;
            state <= cfg.unit_weight ? SuConvStart : SuWeightReq;
          end else begin
            count <= count + 1'b1;
            state <= layer ? SuExpect : SuKeyFetch;
          end
        end

        SuKeyReq: if (rd.req_ready) state <= SuKeyRsp;

        SuKeyRsp: begin
          if (read_done) begin
            read_beats <= 12'd1;
            if (count == cfg.rotations - 1'b1) begin
              read_addr <= cfg.weight_addr;
              state <= cfg.unit_weight ? SuConvStart : SuWeightReq;
            end else begin
              count <= count + 1'b1;
              state <= layer ? SuExpect : SuKeyFetch;
            end
          end
        end

        SuWeightReq: if (rd.req_ready) state <= SuWeightRsp;

        SuWeightRsp: begin
          if (rsp_fire) begin
            weight_log_scale <= rd.rsp_data[PtScale+:LogScaleW];
          end
          if (read_done) begin
            state <= SuConvStart;
          end
        end

        SuConvStart: begin
          read_addr <= conv_level_addr & ~AxiAddrW'(63);
          phase <= conv_level_addr[5:4];
          read_beats <= (12'(conv_level_addr[5:4]) + 12'(dnum) + 12'd5) >> 2;
          cfg.tables_small <= 1'b1;
          count <= '0;
          state <= SuConvReq;
        end

        SuConvReq: if (rd.req_ready) state <= SuConvRsp;

        // ModUp tables of the digits, then ModDown, then rescale; rows are whole LANES groups
        SuConvRsp: begin
          if (entry_valid && !(count == '0 && sub < phase) && conv_entry < dnum + CountW'(2)) begin
            if (conv_words > (32'd1 << (cfg.log_n - LogNW'(LogTablesPerSlot)))) begin
              cfg.tables_small <= 1'b0;
            end
            if (conv_entry < dnum) begin
              cfg.table_addr[conv_entry[2:0]] <= entry_data[ConvEntryW*sub+ConvAddr+:AxiAddrW];
              cfg.table_rows[conv_entry[2:0]] <= LimbRowW'(conv_words >> LogLanes);
            end else if (conv_entry == dnum) begin
              cfg.table_addr[TableModDown] <= entry_data[ConvEntryW*sub+ConvAddr+:AxiAddrW];
              cfg.table_rows[TableModDown] <= LimbRowW'(conv_words >> LogLanes);
            end else begin
              cfg.table_addr[TableRescale] <= entry_data[ConvEntryW*sub+ConvAddr+:AxiAddrW];
              cfg.table_rows[TableRescale] <= LimbRowW'(conv_words >> LogLanes);
            end
          end
          if (beat_end) begin
            count <= count + 1'b1;
            state <= SuConvReq;
          end
          if (multi_done) begin
            count <= '0;
            read_addr <= const_level_addr & ~AxiAddrW'(63);
            phase <= {1'b0, const_level_addr[5]};
            read_beats <= (12'(num_primes) + 12'd1 + 12'(const_level_addr[5])) >> 1;
            state <= SuConstReq;
          end
        end

        SuConstReq: if (rd.req_ready) state <= SuConstRsp;

        SuConstRsp: begin
          if (beat_end) begin
            count <= count + 1'b1;
            state <= SuConstReq;
          end
          if (multi_done) begin
            count <= '0;
            state <= SuSizes;
          end
        end

        SuSizes: begin
          if (sizes_done) begin
            state <= SuDone;
          end
        end

        SuDone: begin
          done  <= 1'b1;
          held  <= 1'b0;
          state <= SuIdle;
        end

        default: state <= SuIdle;
      endcase

      if (cut_short) begin
        state <= SuDone;
      end
    end
  end

endmodule
