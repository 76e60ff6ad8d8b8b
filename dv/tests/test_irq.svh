// IRQ_ENABLE masks irq, not IRQ_STATUS

  task automatic expect_irq_line(input bit level, input string when);
    cycles(2);
    if (irq !== level) fail("test_irq_mask", $sformatf("irq is %b %s", irq, when));
  endtask

  task automatic test_irq_mask();
    record_t record;
    int unsigned value;
    int unsigned done = host.field_value("IRQ.DONE", 1);
    int unsigned error = host.field_value("IRQ.ERROR", 1);

    watchdog.set_budget(20000, "irq_mask");
    ring_setup(4);
    host.write_reg("IRQ_ENABLE", 0);
    set_enable(1);

    // Both events while masked: IRQ_STATUS holds them and irq stays low
    void'(post(reject_desc(constant("ERR_DESC"), 32'h19a0_0001, 1)));
    doorbell();
    expect_record(32'h19a0_0001, constant("ERR_DESC"), 4000, record);
    wait_status("STATUS.HALTED", 1, 2000);
    wait_memory_idle(2000);
    host.expect_reg("IRQ_STATUS", 32'hffff_ffff, done | error);
    expect_irq_line(0, "with both events masked");

    // Unmasking one pending bit raises irq, masking it again drops it
    host.write_reg("IRQ_ENABLE", error);
    expect_irq_line(1, "with ERROR pending and enabled");
    host.write_reg("IRQ_ENABLE", 0);
    expect_irq_line(0, "after IRQ_ENABLE was cleared");
    host.write_reg("IRQ_ENABLE", done);
    expect_irq_line(1, "with DONE pending and enabled");

    // Clearing the other bit leaves irq high; clearing the enabled one drops it
    host.write_reg("IRQ_STATUS", error);
    host.expect_reg("IRQ_STATUS", 32'hffff_ffff, done);
    expect_irq_line(1, "after clearing a bit that is not enabled");
    host.write_reg("IRQ_STATUS", done);
    host.expect_reg("IRQ_STATUS", 32'hffff_ffff, 0);
    expect_irq_line(0, "with nothing pending");

    // Both enabled with nothing pending
    host.write_reg("IRQ_ENABLE", done | error);
    host.read_reg("IRQ_STATUS", value);
    if (value != 0) fail("test_irq_mask", $sformatf("IRQ_STATUS %h after clearing", value));
    expect_irq_line(0, "with both enabled and nothing pending");
    clear_error();
    set_enable(0);
  endtask
