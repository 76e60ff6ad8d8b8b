// Tests of the top-level testbench, selected with +TEST=name

`include "test_regs.svh"
`include "test_ring.svh"
`include "test_abort.svh"
`include "test_qchannel.svh"
`include "test_reset.svh"
`include "test_rotsum.svh"
`include "test_conv.svh"
`include "test_keystream.svh"
`include "test_sleep.svh"
`include "test_axi_error.svh"
`include "test_backpressure.svh"
`include "test_limbs.svh"
`include "test_capacity.svh"
`include "test_random.svh"
`include "test_random_faults.svh"
`include "test_layer_errors.svh"
`include "test_rotsum_errors.svh"
`include "test_queue.svh"
`include "test_job_errors.svh"
`include "test_context.svh"
`include "test_exokay.svh"
`include "test_enable.svh"
`include "test_perf.svh"
`include "test_limits.svh"
`include "test_degrees.svh"
`include "test_ring_high.svh"
`include "test_fetch_error.svh"
`include "test_abort_failed.svh"
`include "test_keydir.svh"
`include "test_irq.svh"

  task automatic run_test(input string name);
    case (name)
      "regs": test_regs();
      "ring": test_ring();
      "qchannel": test_qchannel();
      "reset": test_reset();
      "axi_error": test_axi_error();
      "abort": test_abort();
      "axi_error_job": test_axi_error_job();
      "qchannel_busy": test_qchannel_busy();
      "reset_job": test_reset_job();
      "rotsum": test_rotsum();
      "conv": test_conv();
      "depthwise": test_depthwise();
      "keystream": test_keystream();
      "abort_keystream": test_abort_keystream();
      "sleep_write": test_sleep_write();
      "ntt_speed": test_ntt_speed();
      "accuracy": test_accuracy();
      "backpressure": test_backpressure();
      "all_limbs": test_all_limbs();
      "capacity": test_capacity();
      "random": test_random();
      "layer_errors": test_layer_errors();
      "layer_axi_error": test_layer_axi_error();
      "rotsum_errors": test_rotsum_errors();
      "queue_full": test_queue_full();
      "axi_rd_cancel": test_axi_rd_cancel();
      "axi_wr_job": test_axi_wr_job();
      "context_errors": test_context_errors();
      "exokay": test_exokay();
      "enable_pause": test_enable_pause();
      "perf_counters": test_perf_counters();
      "rotsum_limits": test_rotsum_limits();
      "layer_limits": test_layer_limits();
      "ring_degree": test_ring_degree();
      "ring_high": test_ring_high();
      "fetch_error_job": test_fetch_error_job();
      "abort_failed": test_abort_failed();
      "keydir_entries": test_keydir_entries();
      "irq_mask": test_irq_mask();
      default: fail("tb", $sformatf("no test named %s", name));
    endcase
  endtask
