package mh_tb_adapt_pkg;

  import mh_pkg::*;
  import mh_tb_pkg::*;
  import mh_tb_tests_pkg::*;

  // register header
  import "DPI-C" function int mh_hdr_reg_count();
  import "DPI-C" function string mh_hdr_reg_name(input int index);
  import "DPI-C" function int mh_hdr_reg_access(input int index);
  import "DPI-C" function int mh_hdr_reg_place(input int index);
  import "DPI-C" function int mh_hdr_reg_addr(input int index, input int sc, input int row, input int tap);
  import "DPI-C" function int mh_hdr_reg_reset(input int index, input int num_sc, input int row, input int tap);
  import "DPI-C" function int mh_hdr_field_count(input int index);
  import "DPI-C" function string mh_hdr_field_name(input int index, input int field);
  import "DPI-C" function int mh_hdr_field_shift(input int index, input int field);
  import "DPI-C" function int mh_hdr_field_mask(input int index, input int field);
  import "DPI-C" function int mh_hdr_const(input string name);
  import "DPI-C" function int mh_hdr_sc_cfg_addr(input int sc);
  import "DPI-C" function int mh_hdr_sc_state_addr(input int sc);
  import "DPI-C" function int mh_hdr_sc_snr_addr(input int sc);
  import "DPI-C" function int mh_hdr_sc_weight_addr(input int sc);
  import "DPI-C" function int mh_hdr_sc_slips_addr(input int sc);
  import "DPI-C" function int mh_hdr_sc_reseeds_addr(input int sc);
  import "DPI-C" function int mh_hdr_sc_offset_addr(input int sc);
  import "DPI-C" function int mh_hdr_sc_addr(input int sc, input int offset);
  import "DPI-C" function int mh_hdr_coef_prog_addr(input int sc, input int row, input int tap);
  import "DPI-C" function int mh_hdr_coef_adapt_addr(input int sc, input int row, input int tap);
  import "DPI-C" function int mh_hdr_coef_index(input int sc, input int row, input int tap);
  import "DPI-C" function int mh_hdr_coef_reset(input int row, input int tap);
  import "DPI-C" function int mh_hdr_coef_word(input int re, input int im);
  import "DPI-C" function int mh_hdr_sc_cfg_word(input int skew, input int soft_scale, input int mode);

  // access kinds and placements of the header table
  localparam int HDR_RW = 1;
  localparam int HDR_RO = 2;
  localparam int HDR_WO = 3;
  localparam int HDR_COMMIT = 4;
  localparam int PLACE_GLOBAL = 0;
  localparam int PLACE_SC = 1;
  localparam int PLACE_COEF_PROG = 2;
  localparam int PLACE_COEF_ADAPT = 3;

  // one register instance of the header
  typedef struct {
    int index;
    int addr;
    bit [31:0] reset;
    int access;
    string name;
  } hdr_reg_t;

  class mh_adapt_test extends mh_test;
    hdr_reg_t instances[$];

    function new(mh_env env, string name);
      super.new(env, name);
    endfunction

    function void build_instances();
      hdr_reg_t entry;
      int rows;
      int taps;
      int count;
      instances.delete();
      for (int index = 0; index < mh_hdr_reg_count(); index++) begin
        case (mh_hdr_reg_place(index))
          PLACE_GLOBAL: begin
            count = 1;
            rows = 1;
            taps = 1;
          end
          PLACE_SC: begin
            count = env.num_sc;
            rows = 1;
            taps = 1;
          end
          default: begin
            count = env.num_sc;
            rows = mh_hdr_const("NUM_ROWS");
            taps = mh_hdr_const("NUM_TAPS");
          end
        endcase
        for (int sc = 0; sc < count; sc++) begin
          for (int row = 0; row < rows; row++) begin
            for (int tap = 0; tap < taps; tap++) begin
              entry.index = index;
              entry.addr = mh_hdr_reg_addr(index, sc, row, tap);
              entry.reset = mh_hdr_reg_reset(index, env.num_sc, row, tap);
              entry.access = mh_hdr_reg_access(index);
              entry.name = mh_hdr_reg_place(index) == PLACE_GLOBAL ? mh_hdr_reg_name(index)
                  : $sformatf("%s[%0d][%0d][%0d]", mh_hdr_reg_name(index), sc, row, tap);
              instances.push_back(entry);
            end
          end
        end
      end
    endfunction

    // SC_ENABLE holds one bit per subcarrier of the build, although its header field is 8 bits wide
    function bit [31:0] field_mask(int index, int field);
      bit [31:0] mask = mh_hdr_field_mask(index, field);
      if (mh_hdr_reg_name(index) == "SC_ENABLE") mask &= (32'h1 << env.num_sc) - 1;
      return mask;
    endfunction

    function bit [31:0] field_union(int index);
      bit [31:0] mask = '0;
      for (int field = 0; field < mh_hdr_field_count(index); field++) mask |= field_mask(index, field);
      return mask;
    endfunction

    task write_sc_cfg(int sc, int skew, int soft_scale, int mode);
      write(mh_hdr_sc_cfg_addr(sc), mh_hdr_sc_cfg_word(skew, soft_scale, mode));
    endtask

    task write_coef(int sc, int row, int tap, int re, int im);
      write(mh_hdr_coef_prog_addr(sc, row, tap), mh_hdr_coef_word(re, im));
    endtask

    task read_value(int addr, output bit [31:0] data);
      mh_apb_item item = post(0, addr);
      finish_item(item);
      data = item.rdata;
      if (item.slverr) env.error($sformatf("read of 0x%03x answered with an error", addr));
    endtask
  endclass

  // every register and field through the header
  class t_regs extends mh_adapt_test;
    function new(mh_env env);
      super.new(env, "t_regs");
    endfunction

    function reg_kind_e expected_kind(int access);
      case (access)
        HDR_RW: return REG_RW;
        HDR_RO: return REG_RO;
        HDR_WO: return REG_WO;
        HDR_COMMIT: return REG_COMMIT;
        default: return REG_NONE;
      endcase
    endfunction

    // header against the register map of the testbench and the package
    function void check_header();
      bit [31:0] union_mask;
      bit [31:0] seen_mask;
      int mask;
      int shift;
      if (mh_hdr_const("NUM_ROWS") != NUM_ROWS || mh_hdr_const("NUM_TAPS") != NUM_TAPS ||
          mh_hdr_const("CENTER_TAP") != CENTER_TAP || mh_hdr_const("ROW_XX") != ROW_XX ||
          mh_hdr_const("ROW_XY") != ROW_XY || mh_hdr_const("ROW_YX") != ROW_YX ||
          mh_hdr_const("ROW_YY") != ROW_YY || mh_hdr_const("COEF_ONE") != COEF_ONE ||
          mh_hdr_const("SUPERFRAME_CLOCKS") != SUPERFRAME_CLOCKS ||
          mh_hdr_const("NUM_SC_MAX") != NUM_SC_MAX)
        env.error("header geometry differs from the package");
      if (mh_hdr_const("ADAPT_MODE_FROZEN") != int'(MODE_FROZEN) || mh_hdr_const("ADAPT_MODE_CMA") != int'(MODE_CMA) ||
          mh_hdr_const("ADAPT_MODE_DD") != int'(MODE_DD) || mh_hdr_const("ADAPT_MODE_AUTO") != int'(MODE_AUTO))
        env.error("header adaptation modes differ from the package");
      if (mh_hdr_const("ID_TAG") != 'h4D48 || mh_hdr_const("ID_REVISION") != 'h01)
        env.error("header ID constants differ from the interface document");
      if (mh_hdr_const("MAP_END") != 'hC00) env.error("header map end is not 0xC00");

      for (int index = 0; index < mh_hdr_reg_count(); index++) begin
        union_mask = '0;
        for (int field = 0; field < mh_hdr_field_count(index); field++) begin
          mask = mh_hdr_field_mask(index, field);
          shift = mh_hdr_field_shift(index, field);
          if (mask == 0 || (mask & ((1 << shift) - 1)) != 0 || ((mask >> shift) & 1) == 0)
            env.error($sformatf("%s.%s: shift %0d does not start mask 0x%08x", mh_hdr_reg_name(index),
                                mh_hdr_field_name(index, field), shift, mask));
          if ((union_mask & mask) != 0)
            env.error($sformatf("%s.%s overlaps another field", mh_hdr_reg_name(index),
                                mh_hdr_field_name(index, field)));
          union_mask |= mask;
        end
      end

      foreach (instances[k]) begin
        if (env.regs.kind(instances[k].addr) != expected_kind(instances[k].access))
          env.error($sformatf("%s at 0x%03x: header kind %0d, register map kind %s", instances[k].name,
                              instances[k].addr, instances[k].access, env.regs.kind(instances[k].addr).name()));
        if (instances[k].access == HDR_RW) begin
          if (env.regs.reset_value(instances[k].addr) != instances[k].reset)
            env.error($sformatf("%s: header reset 0x%08x, register map 0x%08x", instances[k].name,
                                instances[k].reset, env.regs.reset_value(instances[k].addr)));
          seen_mask = field_union(instances[k].index);
          if (env.regs.write_mask(instances[k].addr) != seen_mask)
            env.error($sformatf("%s: header fields 0x%08x, register map mask 0x%08x", instances[k].name,
                                seen_mask, env.regs.write_mask(instances[k].addr)));
        end
        for (int j = 0; j < k; j++)
          if (instances[j].addr == instances[k].addr)
            env.error($sformatf("%s and %s share address 0x%03x", instances[j].name, instances[k].name,
                                instances[k].addr));
      end

      // helper macros against the generic ones
      for (int sc = 0; sc < env.num_sc; sc++) begin
        if (mh_hdr_sc_cfg_addr(sc) != mh_hdr_sc_addr(sc, 'h00) || mh_hdr_sc_state_addr(sc) != mh_hdr_sc_addr(sc, 'h04) ||
            mh_hdr_sc_snr_addr(sc) != mh_hdr_sc_addr(sc, 'h08) || mh_hdr_sc_weight_addr(sc) != mh_hdr_sc_addr(sc, 'h0C) ||
            mh_hdr_sc_slips_addr(sc) != mh_hdr_sc_addr(sc, 'h10) || mh_hdr_sc_reseeds_addr(sc) != mh_hdr_sc_addr(sc, 'h14) ||
            mh_hdr_sc_offset_addr(sc) != mh_hdr_sc_addr(sc, 'h18) || mh_hdr_sc_cfg_addr(sc) != sc_addr(sc, SC_CFG))
          env.error($sformatf("subcarrier %0d address macros disagree", sc));
        for (int row = 0; row < NUM_ROWS; row++)
          for (int tap = 0; tap < NUM_TAPS; tap++) begin
            if (mh_hdr_coef_prog_addr(sc, row, tap) != tap_addr(sc, row, tap) ||
                mh_hdr_coef_adapt_addr(sc, row, tap) != mh_hdr_const("COEF_ADAPT_BASE") + mh_hdr_coef_index(sc, row, tap) ||
                mh_hdr_coef_prog_addr(sc, row, tap) != mh_hdr_const("COEF_PROG_BASE") + sc * mh_hdr_const("COEF_SC_STRIDE") +
                row * mh_hdr_const("COEF_ROW_STRIDE") + tap * mh_hdr_const("COEF_TAP_STRIDE"))
              env.error($sformatf("coefficient address macros disagree at sc %0d row %0d tap %0d", sc, row, tap));
            if (mh_hdr_coef_reset(row, tap) != int'(identity_tap(row, tap)))
              env.error($sformatf("header coefficient reset of row %0d tap %0d is not the identity", row, tap));
          end
      end
      if (mh_hdr_coef_word(-1, 1) != 'h0001_0FFF) env.error("header coefficient fields misplaced");
      if (mh_hdr_sc_cfg_word(63, 255, 3) != 'h3_FF3F) env.error("header SC_CFG fields misplaced");
      if (mh_hdr_const("SC_BASE") != ADDR_SC_BASE || mh_hdr_const("SC_STRIDE") != SC_STRIDE)
        env.error("header subcarrier block differs from the interface document");
    endfunction

    function bit mapped(int addr);
      foreach (instances[k]) if (instances[k].addr == addr) return 1;
      return 0;
    endfunction

    // reset values, with the datapath in reset so that status reads their reset values
    task check_reset_values();
      bit [31:0] data;
      foreach (instances[k]) begin
        read_value(instances[k].addr, data);
        if (data != instances[k].reset)
          env.error($sformatf("%s reads 0x%08x in reset, header reset 0x%08x", instances[k].name, data,
                              instances[k].reset));
      end
    endtask

    // each field of each read-write register alone, then reserved bits and byte strobes
    task check_fields();
      bit [31:0] data;
      bit [31:0] expected;
      bit [31:0] fields;
      bit [31:0] pattern;
      bit [31:0] strobe_bits;
      int index;
      foreach (instances[k]) begin
        if (instances[k].access != HDR_RW) continue;
        index = instances[k].index;
        fields = field_union(index);
        expected = instances[k].reset;
        for (int field = 0; field < mh_hdr_field_count(index); field++) begin
          pattern = field_mask(index, field);
          write(instances[k].addr, pattern);
          read_value(instances[k].addr, data);
          if (data != pattern)
            env.error($sformatf("%s.%s all ones: read 0x%08x, expected 0x%08x", instances[k].name,
                                mh_hdr_field_name(index, field), data, pattern));
        end
        write(instances[k].addr, 32'hFFFF_FFFF);
        read_value(instances[k].addr, data);
        if (data != fields)
          env.error($sformatf("%s all ones: read 0x%08x, reserved bits must read zero (fields 0x%08x)",
                              instances[k].name, data, fields));
        expected = fields;
        for (int b = 0; b < 4; b++) begin
          pattern = env.rng.next();
          strobe_bits = 32'hFF << (8 * b);
          write(instances[k].addr, pattern, 4'(1 << b));
          expected = (expected & ~(strobe_bits & fields)) | (pattern & strobe_bits & fields);
          read_value(instances[k].addr, data);
          if (data != expected)
            env.error($sformatf("%s strobe %0d: read 0x%08x, expected 0x%08x", instances[k].name, b, data, expected));
        end
        write(instances[k].addr, instances[k].reset);
      end
    endtask

    // read-only and unmapped addresses answer with an error and change nothing
    task check_errors();
      mh_apb_item item;
      bit [31:0] old_value;
      bit [31:0] new_value;
      foreach (instances[k]) begin
        if (instances[k].access != HDR_RO) continue;
        if (k % 7 != 0 && instances[k].addr >= mh_hdr_const("COEF_ADAPT_BASE")) continue;
        read_value(instances[k].addr, old_value);
        item = post(1, instances[k].addr, ~old_value);
        finish_item(item);
        if (!item.slverr) env.error($sformatf("write to read-only %s completed without error", instances[k].name));
      end
      for (int addr = 0; addr < 'h1000; addr += 4) begin
        if (mapped(addr)) continue;
        item = post(0, addr);
        finish_item(item);
        if (!item.slverr || item.rdata != 0)
          env.error($sformatf("read of unmapped 0x%03x: error %0b data 0x%08x", addr, item.slverr, item.rdata));
        item = post(1, addr, env.rng.next());
        finish_item(item);
        if (!item.slverr) env.error($sformatf("write to unmapped 0x%03x completed without error", addr));
      end
      foreach (instances[k]) begin
        if (k % 5 != 0) continue;
        for (int offset = 1; offset < 4; offset++) begin
          item = post(0, instances[k].addr + offset);
          finish_item(item);
          if (!item.slverr) env.error($sformatf("misaligned read 0x%03x completed without error", instances[k].addr + offset));
          item = post(1, instances[k].addr + offset, 32'hFFFF_FFFF);
          finish_item(item);
          if (!item.slverr) env.error($sformatf("misaligned write 0x%03x completed without error", instances[k].addr + offset));
        end
        read_value(instances[k].addr, new_value);
      end
    endtask

    // write-one request, load mask, write-only clears
    task check_commit_fields();
      int commit_addr = mh_hdr_reg_addr(1, 0, 0, 0);
      int clear_addr = -1;
      int status_addr = -1;
      bit [31:0] data;
      int req_mask = 0;
      int load_mask = 0;
      int load_shift = 0;
      int pending_mask = 0;
      foreach (instances[k]) begin
        if (instances[k].name == "COUNT_CLEAR") clear_addr = instances[k].addr;
        if (instances[k].name == "STATUS") status_addr = instances[k].addr;
        if (instances[k].name == "COMMIT") commit_addr = instances[k].addr;
      end
      for (int index = 0; index < mh_hdr_reg_count(); index++) begin
        if (mh_hdr_reg_name(index) == "COMMIT")
          for (int field = 0; field < mh_hdr_field_count(index); field++) begin
            if (mh_hdr_field_name(index, field) == "REQ") req_mask = mh_hdr_field_mask(index, field);
            if (mh_hdr_field_name(index, field) == "LOAD") begin
              load_mask = mh_hdr_field_mask(index, field);
              load_shift = mh_hdr_field_shift(index, field);
            end
          end
        if (mh_hdr_reg_name(index) == "STATUS")
          for (int field = 0; field < mh_hdr_field_count(index); field++)
            if (mh_hdr_field_name(index, field) == "COMMIT_PENDING") pending_mask = mh_hdr_field_mask(index, field);
      end
      if (clear_addr < 0 || status_addr < 0 || req_mask == 0 || load_mask == 0 || pending_mask == 0) begin
        env.error("COMMIT, STATUS or COUNT_CLEAR fields missing from the header");
        return;
      end

      // write-only register reads zero whatever was written
      for (int b = 0; b < 4; b++) begin
        write(clear_addr, 32'hFFFF_FFFF, 4'(1 << b));
        read_value(clear_addr, data);
        if (data != 0) env.error($sformatf("COUNT_CLEAR reads 0x%08x", data));
      end

      // load mask as a plain field, the request as write one
      wait_superframe_clock(20);
      write(commit_addr, load_mask & ~req_mask);
      read_value(commit_addr, data);
      if (data != (load_mask & ~req_mask)) env.error($sformatf("COMMIT with LOAD all ones reads 0x%08x", data));
      write(commit_addr, 32'hFFFF_FFFF & ~req_mask & ~load_mask);
      read_value(commit_addr, data);
      if (data != 0) env.error($sformatf("COMMIT with reserved bits written reads 0x%08x", data));
      write(commit_addr, (32'h1 << load_shift) | req_mask);
      read_value(commit_addr, data);
      if (data != ((32'h1 << load_shift) | req_mask)) env.error($sformatf("COMMIT pending reads 0x%08x", data));
      read_value(status_addr, data);
      if ((data & pending_mask) == 0) env.error("STATUS.COMMIT_PENDING clear with a request pending");
      write(commit_addr, 32'h2 << load_shift);
      read_value(commit_addr, data);
      if (data != ((32'h3 << load_shift) | req_mask))
        env.error($sformatf("COMMIT after writing 0 to REQ while pending reads 0x%08x", data));
      while (env.pending) env.clock();
      clocks(3);
      read_value(commit_addr, data);
      if (data != 0) env.error($sformatf("COMMIT after the commit reads 0x%08x", data));
      read_value(status_addr, data);
      if ((data & pending_mask) != 0) env.error("STATUS.COMMIT_PENDING set after the commit");
    endtask

    task body();
      mh_chan_set("snr_db", 20.0);
      mh_chan_set("linewidth_hz", 150e3);
      build_instances();
      check_header();
      power_up();
      check_reset_values();
      release_datapath();
      clocks(50);
      check_fields();
      check_errors();
      check_commit_fields();
      clocks(words - env.word);
    endtask
  endclass

  function automatic mh_test create_adapt_test(string name, mh_env env);
    t_regs regs;
    case (name)
      "t_regs": begin
        regs = new(env);
        return regs;
      end
      default: return null;
    endcase
  endfunction

endpackage
