// Expander with flat ports that is held in reset for its first cycle, with its
// outputs masked in that cycle, so that both copies start from their reset values
module m04_expand
  import snk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                 job_valid,
    input  logic [    DescW-1:0] job_desc,
    input  logic [   JobIdW-1:0] job_id,
    input  logic                 job_abort,
    output logic                 job_ready,
    output logic                 job_running,
    output logic                 job_done_valid,
    output logic [   JobIdW-1:0] job_done_id,
    output err_e                 job_done_err,
    output logic [          7:0] job_done_level,
    output logic [         47:0] job_done_log_scale,
    output logic [    LogNW-1:0] job_done_log_n,

    output logic                 rd_req_valid,
    output logic [ AxiAddrW-1:0] rd_req_addr,
    output logic [         11:0] rd_req_beats,
    input  logic                 rd_req_ready,
    input  logic                 rd_rsp_valid,
    input  logic [ AxiDataW-1:0] rd_rsp_data,
    input  logic                 rd_rsp_last,
    input  logic                 rd_rsp_error,
    output logic                 rd_rsp_ready,

    output logic                 seq_uop_valid,
    output uop_t                 seq_uop,
    input  logic                 seq_uop_ready,
    output logic                 seq_prime_we,
    output logic [PrimeIdxW-1:0] seq_prime_idx,
    output prime_t               seq_prime_data,
    output logic                 seq_flush,
    input  logic                 seq_idle,
    input  logic                 seq_err_valid,
    input  err_e                 seq_err_code
);

  logic started;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  snk_job_if job ();
  snk_mem_rd_if rd ();
  snk_seq_if seq ();

  snk_seq_expand u_expand (
      .clk  (clk),
      .rst_n(rst_n && started),
      .job  (job.seq),
      .rd   (rd.client),
      .seq  (seq.expander)
  );

  // Inputs
  assign job.valid = job_valid;
  assign job.desc = job_desc;
  assign job.id = job_id;
  assign job.abort = job_abort;
  assign rd.req_ready = rd_req_ready;
  assign rd.rsp_valid = rd_rsp_valid;
  assign rd.rsp_data = rd_rsp_data;
  assign rd.rsp_last = rd_rsp_last;
  assign rd.rsp_error = rd_rsp_error;
  assign seq.uop_ready = seq_uop_ready;
  assign seq.idle = seq_idle;
  assign seq.err_valid = seq_err_valid;
  assign seq.err_code = seq_err_code;

  // Outputs, masked in the reset cycle
  assign job_ready = started && job.ready;
  assign job_running = started && job.running;
  assign job_done_valid = started && job.done_valid;
  assign job_done_id = started ? job.done_id : '0;
  assign job_done_err = started ? job.done_err : ERR_NONE;
  assign job_done_level = started ? job.done_level : '0;
  assign job_done_log_scale = started ? job.done_log_scale : '0;
  assign job_done_log_n = started ? job.done_log_n : '0;
  assign rd_req_valid = started && rd.req_valid;
  assign rd_req_addr = started ? rd.req_addr : '0;
  assign rd_req_beats = started ? rd.req_beats : '0;
  assign rd_rsp_ready = started && rd.rsp_ready;
  assign seq_uop_valid = started && seq.uop_valid;
  assign seq_uop = started ? seq.uop : '0;
  assign seq_prime_we = started && seq.prime_we;
  assign seq_prime_idx = started ? seq.prime_idx : '0;
  assign seq_prime_data = started ? seq.prime_data : '0;
  assign seq_flush = started && seq.flush;

endmodule
