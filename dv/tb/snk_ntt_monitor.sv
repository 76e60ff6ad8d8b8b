// Cycles from issue to retire of every NTT micro-op, probed inside the engine
module snk_ntt_monitor
  import snk_tb_pkg::*;
#(
    parameter int unsigned TAG_W = 10,
    parameter int unsigned LOG_N_W = 5
) (
    input logic               clk,
    input logic               rst_n,
    input logic               valid,
    input logic               ready,
    input logic [  TAG_W-1:0] tag,
    input logic [LOG_N_W-1:0] log_n,
    input logic               retire_valid,
    input logic [  TAG_W-1:0] retire_tag
);

  typedef struct {
    logic [TAG_W-1:0] tag;
    int unsigned      log_n;
    longint unsigned  issued;
  } pending_t;

  pending_t pending[$];
  longint unsigned cycle = 0;
  int unsigned transforms[32];
  longint unsigned worst[32];
  longint unsigned total[32];

  // Transform in the unit, for tests that aim at a point inside one. A micro-op issued while
  // another is still in the unit is taken to start when that one retires.
  longint unsigned started = 0;
  longint unsigned start_cycle = 0;
  int unsigned start_log_n = 0;

  // Every retired transform: the cycle it started, the cycle it retired and its size
  longint unsigned history_start[$];
  longint unsigned history_retire[$];
  int unsigned history_log_n[$];

  function automatic void clear();
    foreach (transforms[i]) begin
      transforms[i] = 0;
      worst[i] = 0;
      total[i] = 0;
    end
  endfunction

  initial clear();

  function automatic int unsigned in_flight();
    return pending.size();
  endfunction

  function automatic void report();
    foreach (transforms[i])
      if (transforms[i] != 0)
        note("ntt_monitor", $sformatf("N = 2^%0d: %0d transforms, worst %0d cycles, mean %0d", i,
                                      transforms[i], worst[i], total[i] / transforms[i]));
  endfunction

  always @(posedge clk) begin
    pending_t entry;
    longint unsigned span;
    cycle++;
    if (rst_n !== 1'b1) begin
      pending.delete();
    end else begin
      if (retire_valid === 1'b1) begin
        if (pending.size() == 0 || pending[0].tag !== retire_tag) begin
          fail("ntt_monitor", $sformatf("NTT retired tag %0d out of issue order", retire_tag));
        end else begin
          entry = pending.pop_front();
          span = cycle - entry.issued;
          transforms[entry.log_n]++;
          total[entry.log_n] += span;
          if (span > worst[entry.log_n]) worst[entry.log_n] = span;
          history_start.push_back(start_cycle);
          history_retire.push_back(cycle);
          history_log_n.push_back(entry.log_n);
          if (pending.size() != 0) begin
            started++;
            start_cycle = cycle;
            start_log_n = pending[0].log_n;
          end
        end
      end
      if (valid === 1'b1 && ready === 1'b1) begin
        entry.tag = tag;
        entry.log_n = log_n;
        entry.issued = cycle;
        if (pending.size() == 0) begin
          started++;
          start_cycle = cycle;
          start_log_n = log_n;
        end
        pending.push_back(entry);
      end
    end
  end

endmodule
