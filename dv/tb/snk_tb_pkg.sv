// Shared testbench types, memory access and checking helpers
package snk_tb_pkg;

  // Device memory, kept on the C side
  import "DPI-C" function void snk_tb_mem_read_beat(input longint addr, output bit [511:0] data);
  import "DPI-C" function void snk_tb_mem_write_beat(input longint addr, input bit [511:0] data,
                                                     input bit [63:0] strobe);
  import "DPI-C" function longint snk_tb_mem_coeff(input longint base, input longint index);
  import "DPI-C" function void snk_tb_mem_put_coeff(input longint base, input longint index,
                                                    input longint coeff);
  import "DPI-C" function int snk_tb_mem_byte(input longint addr);
  import "DPI-C" function void snk_tb_mem_put_byte(input longint addr, input int value);
  import "DPI-C" function int snk_tb_mem_load(input string path, input longint addr);
  import "DPI-C" function int snk_tb_mem_dump(input string path, input longint addr,
                                              input longint bytes);
  import "DPI-C" function void snk_tb_mem_reset();
  import "DPI-C" function void snk_tb_mem_fill(input longint addr, input longint bytes, input int value);

  // Reference model
  import "DPI-C" function int snk_model_new(input int seed);
  import "DPI-C" function void snk_model_free(input int h);
  import "DPI-C" function void snk_model_drop_keys(input int h);
  import "DPI-C" function void snk_model_drop_image(input int h);
  import "DPI-C" function int snk_model_set(input int h, input string name, input longint value);
  import "DPI-C" function int snk_model_build(input int h);
  import "DPI-C" function int snk_model_predict(input int h);
  import "DPI-C" function longint snk_model_image_size(input int h);
  import "DPI-C" function longint snk_model_addr(input int h, input string name);
  import "DPI-C" function int snk_model_expect_status(input int h);
  import "DPI-C" function int snk_model_streamed_calls(input int h);
  import "DPI-C" function int snk_model_keydir_entries(input int h);
  import "DPI-C" function int snk_model_expect_keydir(input int h, input int entry);
  import "DPI-C" function int snk_model_expect_level(input int h);
  import "DPI-C" function longint snk_model_expect_scale(input int h);
  import "DPI-C" function int snk_model_outputs(input int h);
  import "DPI-C" function longint snk_model_output_size(input int h);
  import "DPI-C" function int snk_model_compare(input int h, input int out);
  import "DPI-C" function int snk_model_mismatch(input int h, input int field);
  import "DPI-C" function real snk_model_decode_error(input int h, input int out, input int max);
  import "DPI-C" function int snk_model_dump(input int h, input int out, input string path);

  // Image transfer and checks on the C side
  import "DPI-C" function longint snk_tb_model_load(input int h, input longint base);
  import "DPI-C" function longint snk_tb_model_collect(input int h, input int out, input longint addr);
  import "DPI-C" function void snk_tb_model_expected(input int h, input int out, input longint addr);
  import "DPI-C" function int snk_tb_compare_ct(input longint actual, input longint expected,
                                                input longint context_addr, output int poly,
                                                output int limb, output int coeff, output longint got,
                                                output longint want, output int count,
                                                output int header_byte);

  localparam int unsigned BeatBytes = 64;

  // Bank sleep entry (interface document, section Clock gating and bank sleep)
  localparam int unsigned SleepRequestIdleCycle = 3;
  localparam int unsigned ArraySleepRequestCycles = 3;
  localparam int unsigned SleepEntryAwakeCycles = SleepRequestIdleCycle - 1 + ArraySleepRequestCycles;

  // Failures seen by any component
  int unsigned error_count = 0;
  int unsigned error_limit = 20;

  function automatic void fail(input string where, input string message);
    error_count++;
    $display("%0t ERROR %s: %s", $time, where, message);
    if (error_count >= error_limit) begin
      $display("%0t ERROR too many errors, stopping", $time);
      $fatal(1, "error limit reached");
    end
  endfunction

  function automatic void note(input string where, input string message);
    $display("%0t %s: %s", $time, where, message);
  endfunction

  // Seeded xorshift so both simulators draw the same stream
  class snk_rand;
    int unsigned state;

    function new(input int unsigned seed);
      state = (seed == 0) ? 32'h9e37_79b9 : seed;
      void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    // True with the given percentage
    function bit chance(input int unsigned percent);
      if (percent == 0) return 1'b0;
      return (next() % 100) < percent;
    endfunction

    function int unsigned range(input int unsigned low, input int unsigned high);
      if (high <= low) return low;
      return low + next() % (high - low + 1);
    endfunction

    function longint unsigned next64();
      longint unsigned upper;
      upper = next();
      return (upper << 32) | next();
    endfunction
  endclass

  // Memory helpers
  function automatic void mem_write32(input longint unsigned addr, input int unsigned value);
    for (int i = 0; i < 4; i++) snk_tb_mem_put_byte(addr + i, int'((value >> (8 * i)) & 8'hff));
  endfunction

  function automatic int unsigned mem_read32(input longint unsigned addr);
    int unsigned value = 0;
    for (int i = 3; i >= 0; i--) value = (value << 8) | (snk_tb_mem_byte(addr + i) & 8'hff);
    return value;
  endfunction

  function automatic void mem_write64(input longint unsigned addr, input longint unsigned value);
    mem_write32(addr, value[31:0]);
    mem_write32(addr + 4, value[63:32]);
  endfunction

  function automatic longint unsigned mem_read64(input longint unsigned addr);
    longint unsigned value;
    value[31:0] = mem_read32(addr);
    value[63:32] = mem_read32(addr + 4);
    return value;
  endfunction

  function automatic void mem_fill(input longint unsigned addr, input longint unsigned bytes,
                                   input int value);
    snk_tb_mem_fill(addr, bytes, value);
  endfunction

  // Layouts from the software header
  import "DPI-C" function int snk_tb_constant(input string name);

  function automatic int unsigned constant(input string name);
    int value = snk_tb_constant(name);
    if (value < 0) begin
      fail("tb_pkg", $sformatf("constant %s is not in the register header", name));
      return 0;
    end
    return value;
  endfunction

  // One 64-byte layer descriptor
  class snk_desc;
    byte unsigned bytes[64];

    function new();
      foreach (bytes[i]) bytes[i] = 0;
    endfunction

    function void set(input string field, input longint unsigned value, input int unsigned size);
      int unsigned offset = constant(field);
      for (int i = 0; i < size; i++) bytes[offset+i] = byte'(value >> (8 * i));
    endfunction

    function longint unsigned get(input string field, input int unsigned size);
      int unsigned offset = constant(field);
      longint unsigned value = 0;
      for (int i = size - 1; i >= 0; i--) value = (value << 8) | bytes[offset+i];
      return value;
    endfunction

    function void set_address(input string field, input longint unsigned addr);
      set(field, addr, 5);
    endfunction

    // Header fields
    function void header(input int unsigned opcode, input int unsigned flags, input int unsigned tag);
      set("DESC_OPCODE", opcode, 1);
      set("DESC_FLAGS", flags, 1);
      set("DESC_TAG", tag, 4);
    endfunction

    function void rotsum(input int unsigned rotations, input int unsigned outputs,
                         input int unsigned out_stride, input int unsigned w_stride);
      set("DESC_ROTSUM_ROTATIONS", rotations, 2);
      set("DESC_ROTSUM_OUTPUTS", outputs, 2);
      set("DESC_ROTSUM_OUT_STRIDE", out_stride, 4);
      set("DESC_ROTSUM_W_STRIDE", w_stride, 4);
    endfunction

    function void conv(input int unsigned height, input int unsigned width,
                       input int unsigned channels_in, input int unsigned channels_out,
                       input int unsigned gap, input int unsigned kernel, input int unsigned stride);
      set("DESC_CONV_HEIGHT", height, 2);
      set("DESC_CONV_WIDTH", width, 2);
      set("DESC_CONV_CHANNELS_IN", channels_in, 2);
      set("DESC_CONV_CHANNELS_OUT", channels_out, 2);
      set("DESC_CONV_GAP", gap, 2);
      set("DESC_CONV_KERNEL", kernel, 1);
      set("DESC_CONV_STRIDE", stride, 1);
    endfunction

    function void store(input longint unsigned addr);
      foreach (bytes[i]) snk_tb_mem_put_byte(addr + i, bytes[i]);
    endfunction

    function void load(input longint unsigned addr);
      foreach (bytes[i]) bytes[i] = byte'(snk_tb_mem_byte(addr + i));
    endfunction
  endclass

  // One completion record as read back from memory
  typedef struct {
    int unsigned     tag;
    int unsigned     status;
    int unsigned     level;
    int unsigned     valid;
    longint unsigned scale;
    int unsigned     cycles;
    int unsigned     index;
    bit              reserved_clear;
  } record_t;

  function automatic record_t read_record(input longint unsigned addr);
    record_t record;
    record.tag = mem_read32(addr + constant("REC_TAG"));
    record.status = snk_tb_mem_byte(addr + constant("REC_STATUS"));
    record.level = snk_tb_mem_byte(addr + constant("REC_LEVEL"));
    record.valid = snk_tb_mem_byte(addr + constant("REC_VALID"));
    record.scale = mem_read64(addr + constant("REC_SCALE"));
    record.cycles = mem_read32(addr + constant("REC_CYCLES"));
    record.index = mem_read32(addr + constant("REC_INDEX")) & 32'hffff;
    record.reserved_clear = snk_tb_mem_byte(addr + 7) == 0 && record.scale[63:48] == 0;
    for (int i = 22; i < 64; i++) if (snk_tb_mem_byte(addr + i) != 0) record.reserved_clear = 0;
    return record;
  endfunction

  function automatic string record_text(input record_t record);
    return $sformatf("tag %h status %0d level %0d valid %0d scale %h cycles %0d index %0d",
                     record.tag, record.status, record.level, record.valid, record.scale,
                     record.cycles, record.index);
  endfunction

endpackage
