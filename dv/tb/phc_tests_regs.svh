  // register header, through dv/tb/phc_regs_header.c
  import "DPI-C" function int phc_hdr_reg_count();
  import "DPI-C" function string phc_hdr_reg_name(input int index);
  import "DPI-C" function int phc_hdr_reg_offset(input int index);
  import "DPI-C" function int phc_hdr_offset_of(input string name);
  import "DPI-C" function int unsigned phc_hdr_id_value();
  import "DPI-C" function int phc_hdr_field_count();
  import "DPI-C" function string phc_hdr_field_reg(input int index);
  import "DPI-C" function string phc_hdr_field_name(input int index);
  import "DPI-C" function int phc_hdr_field_shift(input int index);
  import "DPI-C" function int unsigned phc_hdr_field_mask(input int index);
  import "DPI-C" function int phc_hdr_field_has_reset(input int index);
  import "DPI-C" function int unsigned phc_hdr_field_reset(input int index);
  import "DPI-C" function int phc_hdr_tbl_offset(
    input int table_point,
    input int field
  );
  import "DPI-C" function int phc_hdr_tbl_words();
  import "DPI-C" function int phc_hdr_tbl_count();
  import "DPI-C" function string phc_hdr_tbl_name(input int index);
  import "DPI-C" function int phc_hdr_tbl_index(input int index);
  import "DPI-C" function int phc_hdr_tbl_mr_index(input int number);
  import "DPI-C" function int phc_hdr_tbl_width(input int field);
  import "DPI-C" function int phc_hdr_tbl_reset_fields();
  import "DPI-C" function int unsigned phc_hdr_tbl_reset(
    input int table_point,
    input int field
  );
  import "DPI-C" function int phc_hdr_cnt_count();
  import "DPI-C" function int phc_hdr_cnt_offset(
    input int pc,
    input int counter
  );
  import "DPI-C" function int phc_hdr_ref_mode(input int index);

  typedef enum int {
    REGS_RW,
    REGS_RO,
    REGS_W1C,
    REGS_WO
  } regs_access_t;

  typedef struct {
    string reg_name;
    string name;
    int shift;
    int width;
    regs_access_t access;
    int reset;
  } regs_field_t;

  localparam int REGS_TBL_WORDS = 36;
  localparam int REGS_TBL_FIELDS = 28;
  localparam int REGS_CNT_WORDS = 5;
  localparam bit [31:0] REGS_START_BIT = 32'h100;
  localparam bit [31:0] REGS_STATUS_RUN = 32'h404;

  // timing table reset values of points 0, 1 and 2 (interface specification, Timing tables)
  localparam int REGS_TBL_RESET[3][REGS_TBL_FIELDS] = '{
      '{7, 2, 3, 3, 3, 6, 7, 1, 3, 1, 1, 5, 2, 2, 1, 2, 8, 87, 54, 3, 5, 4, 90, 4, 4, 1300, 82, 16},
      '{6, 2, 2, 2, 2, 4, 4, 1, 2, 1, 1, 3, 2, 2, 1, 1, 7, 52, 32, 2, 3, 2, 54, 2, 2, 780, 49, 8},
      '{5, 2, 2, 2, 1, 2, 2, 1, 1, 1, 1, 2, 2, 2, 1, 1, 6, 26, 16, 1, 2, 1, 27, 1, 1, 390, 25, 2}
  };
  localparam int REGS_TBL_WIDTH[REGS_TBL_FIELDS] = '{
      6,
      6,
      8,
      8,
      8,
      8,
      8,
      8,
      8,
      8,
      8,
      8,
      8,
      8,
      8,
      8,
      8,
      10,
      10,
      8,
      8,
      8,
      10,
      8,
      8,
      16,
      12,
      8
  };

  // specification model
  function automatic string regs_tbl_name(int index);
    case (index)
      0: return "RL";
      1: return "WL";
      2: return "RCDRD";
      3: return "RCDWR";
      4: return "RP";
      5: return "RAS";
      6: return "RC";
      7: return "RTP";
      8: return "WR";
      9: return "RRDS";
      10: return "RRDL";
      11: return "FAW";
      12: return "CCDS";
      13: return "CCDL";
      14: return "WTRS";
      15: return "WTRL";
      16: return "RTW";
      17: return "RFCAB";
      18: return "RFCPB";
      19: return "RREFD";
      20: return "MRD";
      21: return "XP";
      22: return "XS";
      23: return "CKESR";
      24: return "PD";
      25: return "REFIAB";
      26: return "REFIPB";
      27: return "REFWAIT";
      default: return $sformatf("MR%0d", index - REGS_TBL_FIELDS);
    endcase
  endfunction

  function automatic int regs_tbl_width(int index);
    return (index < REGS_TBL_FIELDS) ? REGS_TBL_WIDTH[index] : 8;
  endfunction

  function automatic bit [31:0] regs_tbl_reset(int table_point, int index);
    return (index < REGS_TBL_FIELDS) ? 32'(REGS_TBL_RESET[table_point][index]) : 32'h0;
  endfunction

  function automatic bit [11:0] regs_tbl_addr(int table_point, int index);
    return 12'(32'h100 + 32'h100 * 32'(table_point) + 32'(4 * index));
  endfunction

  function automatic bit [11:0] regs_cnt_addr(int pc, int counter);
    return 12'(32'h400 + 32'h20 * 32'(pc) + 32'(4 * counter));
  endfunction

  function automatic int regs_spec_offset(string name);
    case (name)
      "ID": return 'h000;
      "CTRL": return 'h004;
      "STATUS": return 'h008;
      "ERR": return 'h00C;
      "DEBT": return 'h010;
      "MAP": return 'h020;
      "HASH_PC": return 'h024;
      "HASH_BG0": return 'h028;
      "HASH_BG1": return 'h02C;
      "HASH_BA0": return 'h030;
      "HASH_BA1": return 'h034;
      "REF_CTRL": return 'h040;
      "REF_CONT": return 'h048;
      "SCH_WM": return 'h050;
      "SCH_AGE": return 'h054;
      "PD": return 'h060;
      "INIT": return 'h064;
      "CNT_CTRL": return 'h080;
      default: return -1;
    endcase
  endfunction

  function automatic regs_field_t regs_field(string reg_name, string name, int shift, int width,
                                             regs_access_t access, int reset);
    regs_field_t field;
    field.reg_name = reg_name;
    field.name = name;
    field.shift = shift;
    field.width = width;
    field.access = access;
    field.reset = reset;
    return field;
  endfunction

  function automatic bit [31:0] regs_field_mask(regs_field_t field);
    return 32'(((33'd1 << field.width) - 33'd1) << field.shift);
  endfunction

  function automatic void regs_spec_fields(ref regs_field_t fields[$]);
    string hash_names[5] = '{"HASH_PC", "HASH_BG0", "HASH_BG1", "HASH_BA0", "HASH_BA1"};
    fields.delete();
    fields.push_back(regs_field("CTRL", "POINT", 0, 2, REGS_RW, 0));
    fields.push_back(regs_field("CTRL", "START", 8, 1, REGS_WO, 0));
    fields.push_back(regs_field("STATUS", "POINT", 0, 2, REGS_RO, 0));
    fields.push_back(regs_field("STATUS", "INIT_DONE", 2, 1, REGS_RO, 0));
    fields.push_back(regs_field("STATUS", "SWITCH_BUSY", 3, 1, REGS_RO, 0));
    fields.push_back(regs_field("STATUS", "PD", 4, 1, REGS_RO, 0));
    fields.push_back(regs_field("STATUS", "SR", 5, 1, REGS_RO, 0));
    fields.push_back(regs_field("STATUS", "TEMP_HOT", 6, 1, REGS_RO, 0));
    fields.push_back(regs_field("STATUS", "STATE", 8, 4, REGS_RO, 0));
    fields.push_back(regs_field("ERR", "ORPHAN_PC0", 0, 1, REGS_W1C, 0));
    fields.push_back(regs_field("ERR", "ORPHAN_PC1", 1, 1, REGS_W1C, 0));
    fields.push_back(regs_field("ERR", "DECERR", 2, 1, REGS_W1C, 0));
    fields.push_back(regs_field("ERR", "PSLVERR", 3, 1, REGS_W1C, 0));
    fields.push_back(regs_field("DEBT", "PC0", 0, 5, REGS_RO, 0));
    fields.push_back(regs_field("DEBT", "PC1", 8, 5, REGS_RO, 0));
    fields.push_back(regs_field("MAP", "MODE", 0, 1, REGS_RW, 0));
    foreach (hash_names[i]) fields.push_back(regs_field(hash_names[i], "MASK", 0, 15, REGS_RW, 0));
    fields.push_back(regs_field("REF_CTRL", "MODE", 0, 2, REGS_RW, 2));
    fields.push_back(regs_field("REF_CTRL", "ORDER", 4, 1, REGS_RW, 1));
    fields.push_back(regs_field("REF_CTRL", "POST", 8, 4, REGS_RW, 8));
    fields.push_back(regs_field("REF_CTRL", "PULL", 12, 4, REGS_RW, 4));
    fields.push_back(regs_field("REF_CTRL", "CONT_EN", 16, 1, REGS_RW, 1));
    fields.push_back(regs_field("REF_CONT", "ON", 0, 5, REGS_RW, 6));
    fields.push_back(regs_field("REF_CONT", "OFF", 8, 5, REGS_RW, 1));
    fields.push_back(regs_field("SCH_WM", "HIGH", 0, 6, REGS_RW, 24));
    fields.push_back(regs_field("SCH_WM", "LOW", 8, 6, REGS_RW, 8));
    fields.push_back(regs_field("SCH_WM", "MIN_BATCH", 16, 6, REGS_RW, 8));
    fields.push_back(regs_field("SCH_AGE", "CAP", 0, 12, REGS_RW, 96));
    fields.push_back(regs_field("PD", "EN", 0, 1, REGS_RW, 0));
    fields.push_back(regs_field("PD", "IDLE", 16, 10, REGS_RW, 64));
    fields.push_back(regs_field("INIT", "RESET_HOLD", 0, 20, REGS_RW, 66667));
    fields.push_back(regs_field("CNT_CTRL", "CLEAR", 0, 1, REGS_WO, 0));
  endfunction

  function automatic int regs_find_field(ref regs_field_t fields[$], input string reg_name,
                                         input string name);
    foreach (fields[i]) if (fields[i].reg_name == reg_name && fields[i].name == name) return i;
    return -1;
  endfunction

  // writable bits and reset value of every read-write word (configuration and tables)
  function automatic void regs_rw_map(ref bit [31:0] mask[int], ref bit [31:0] reset[int]);
    regs_field_t fields[$];
    regs_spec_fields(fields);
    mask.delete();
    reset.delete();
    foreach (fields[i]) begin
      int offset = regs_spec_offset(fields[i].reg_name);
      if (fields[i].access != REGS_RW) continue;
      if (!mask.exists(offset)) begin
        mask[offset]  = '0;
        reset[offset] = '0;
      end
      mask[offset] |= regs_field_mask(fields[i]);
      reset[offset] |= 32'(fields[i].reset) << fields[i].shift;
    end
    for (int table_point = 0; table_point < 3; table_point++) begin
      for (int index = 0; index < REGS_TBL_WORDS; index++) begin
        mask[int'(regs_tbl_addr(table_point, index))]  = (32'd1 << regs_tbl_width(index)) - 32'd1;
        reset[int'(regs_tbl_addr(table_point, index))] = regs_tbl_reset(table_point, index);
      end
    end
  endfunction

  function automatic bit regs_mapped(bit [11:0] addr);
    if (addr[1:0] != 2'd0) return 1'b0;
    if (addr < 12'h100) begin
      regs_field_t fields[$];
      regs_spec_fields(fields);
      if (addr == 12'h000 || addr == 12'h010) return 1'b1;
      foreach (fields[i]) if (regs_spec_offset(fields[i].reg_name) == int'(addr)) return 1'b1;
      return 1'b0;
    end
    if (addr < 12'h400) return int'(addr[7:2]) < REGS_TBL_WORDS;
    if (addr < 12'h440) return int'(addr[4:2]) < REGS_CNT_WORDS;
    return 1'b0;
  endfunction

  function automatic bit [31:0] regs_lanes(bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // bus access
  task automatic regs_bus(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb,
                          output bit [31:0] read_data, output bit error);
    bit timed_out;
    apb_driver.access(write, addr, data, strb, read_data, error, timed_out);
    if (timed_out) fail($sformatf("APB %s %h: no PREADY", write ? "write" : "read", addr));
  endtask

  task automatic regs_put(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    bit [31:0] read_data;
    bit error;
    regs_bus(1'b1, addr, data, strb, read_data, error);
    check(
        !error && read_data == 32'h0, $sformatf(
        "write %h data %h strobes %b: pslverr %0d read data %h", addr, data, strb, error, read_data
        ));
  endtask

  task automatic regs_expect(bit [11:0] addr, bit [31:0] expected, string text);
    bit [31:0] value;
    apb_read(addr, value);
    check(value == expected, $sformatf("%s: %h reads %h, expected %h", text, addr, value, expected
          ));
  endtask

  task automatic regs_quiet();
    set_refresh(int'(PHC_REF_OFF), 1, 8, 4, 1, 6, 1);
    load_refresh(int'(PHC_REF_OFF), 8);
  endtask

  task automatic regs_read_counters(output bit [31:0] count[2][REGS_CNT_WORDS]);
    for (int pc = 0; pc < 2; pc++)
      for (int k = 0; k < REGS_CNT_WORDS; k++) apb_read(regs_cnt_addr(pc, k), count[pc][k]);
  endtask

  // reset values
  task automatic regs_check_resets(string tag, bit after_init);
    bit [31:0] mask[int];
    bit [31:0] reset[int];
    bit [31:0] value;
    bit [31:0] count[2][REGS_CNT_WORDS];
    string spec_diff;
    string header_diff;
    regs_rw_map(mask, reset);

    regs_expect(PHC_R_ID, 32'h5048_4301, {tag, " ID"});
    apb_read(PHC_R_STATUS, value);
    if (after_init)
      check(value == REGS_STATUS_RUN, $sformatf(
            "%s: STATUS %h, expected %h", tag, value, REGS_STATUS_RUN));
    else
      check(value[7:0] == 8'h0 && value[11:8] <= 4'd1 && value[31:12] == '0, $sformatf(
            "%s: STATUS %h, expected point 0, INIT_DONE 0 and state INIT_CLOCK or INIT_RESET",
            tag,
            value
            ));
    regs_expect(PHC_R_ERR, 32'h0, {tag, " ERR"});
    regs_expect(PHC_R_CNT_CTRL, 32'h0, {tag, " CNT_CTRL"});
    apb_read(PHC_R_DEBT, value);
    if (after_init)
      check((value & ~32'h1f1f) == '0 && $signed(value[4:0]) >= -4 && $signed(value[4:0]
            ) <= 8 && $signed(value[12:8]) >= -4 && $signed(value[12:8]) <= 8, $sformatf(
            "%s: DEBT %h outside the reset bounds -4..8", tag, value));
    else check(value == 32'h0, $sformatf("%s: DEBT %h, expected 0", tag, value));

    // configuration and tables against the specification
    foreach (mask[addr]) begin
      apb_read(12'(addr), value);
      if (value != reset[addr])
        spec_diff = {spec_diff, $sformatf(" %h=%h(%h)", addr, value, reset[addr])};
      if (addr >= 'h100 && int'(addr[7:2]) < phc_hdr_tbl_reset_fields()) begin
        int table_point = (addr >> 8) - 1;
        bit [31:0] header = phc_hdr_tbl_reset(table_point, int'(addr[7:2]));
        if (value != header)
          header_diff = {
            header_diff,
            $sformatf(
                " TBL%0d.%s hw %0d header %0d",
                table_point,
                regs_tbl_name(
                    int'(addr[7:2])
                ),
                value,
                header
            )
          };
      end
    end
    check(spec_diff == "", {
          tag, ": reset value differs from the specification, offset=read(spec):", spec_diff});

    // header reset macros
    for (int i = 0; i < phc_hdr_field_count(); i++) begin
      bit [31:0] field_mask = phc_hdr_field_mask(i);
      int offset = phc_hdr_offset_of(phc_hdr_field_reg(i));
      if (phc_hdr_field_has_reset(i) == 0) continue;
      apb_read(12'(offset), value);
      value = (value & field_mask) >> phc_hdr_field_shift(i);
      if (value != phc_hdr_field_reset(i))
        header_diff = {
          header_diff,
          $sformatf(
              " %s.%s hw %0d header %0d",
              phc_hdr_field_reg(
                  i
              ),
              phc_hdr_field_name(
                  i
              ),
              value,
              phc_hdr_field_reset(
                  i
              )
          )
        };
    end
    apb_read(PHC_R_ID, value);
    if (value != phc_hdr_id_value())
      header_diff = {header_diff, $sformatf(" ID hw %h header %h", value, phc_hdr_id_value())};
    check(header_diff == "", {tag, ": hardware reset value differs from the header:", header_diff});

    // counters
    regs_read_counters(count);
    for (int pc = 0; pc < 2; pc++) begin
      if (after_init)
        check(count[pc][0] == 0, $sformatf(
              "%s: PC%0d REFAB counter %0d in per-bank mode", tag, pc, count[pc][0]));
      else
        check(count[pc].or() == 0, $sformatf(
              "%s: PC%0d counters %p, expected zero", tag, pc, count[pc]));
    end
  endtask

  // the reset values of the register map itself
  task automatic regs_cross_check_spec();
    string diff;
    for (int table_point = 0; table_point < 3; table_point++) begin
      bit [28*16-1:0] packed_table = table_point == 0 ? PHC_TBL_RST_P0 : table_point == 1 ? PHC_TBL_RST_P1 :
            PHC_TBL_RST_P2;
      for (int index = 0; index < REGS_TBL_FIELDS; index++)
      if (int'(packed_table[index*16+:16]) != REGS_TBL_RESET[table_point][index])
        diff = {
          diff,
          $sformatf(
              " TBL%0d.%s %0d/%0d",
              table_point,
              regs_tbl_name(
                  index
              ),
              packed_table[index*16+:16],
              REGS_TBL_RESET[table_point][index]
          )
        };
    end
    check(diff == "", {"register map include and interface specification disagree:", diff});
  endtask

  task automatic regs_scramble();
    bit [31:0] mask [int];
    bit [31:0] reset[int];
    regs_rw_map(mask, reset);
    foreach (mask[addr]) regs_put(12'(addr), ~reset[addr] & mask[addr] & ~REGS_START_BIT, 4'hf);
  endtask

  task automatic regs_test_reset_values();
    regs_cross_check_spec();
    regs_check_resets("after the first initialization", 1'b1);
    regs_scramble();
    reset_pulse();
    repeat (8) @(posedge clk);
    regs_check_resets("in initialization after a reset", 1'b0);
    wait_init();
    regs_check_resets("after the second initialization", 1'b1);
  endtask

  // access types
  task automatic regs_test_access();
    bit [31:0] mask[int];
    bit [31:0] reset[int];
    bit [31:0] shadow[int];
    int addrs[$];
    bit [11:0] read_only[$];
    bit [31:0] value;
    bit [31:0] again;
    regs_quiet();
    regs_rw_map(mask, reset);
    foreach (mask[addr]) addrs.push_back(addr);

    // read-only words ignore writes without error
    read_only = '{PHC_R_ID, PHC_R_STATUS};
    for (int pc = 0; pc < 2; pc++)
      for (int k = 0; k < REGS_CNT_WORDS; k++) read_only.push_back(regs_cnt_addr(pc, k));
    foreach (read_only[i]) begin
      apb_read(read_only[i], value);
      regs_put(read_only[i], ~value, 4'hf);
      apb_read(read_only[i], again);
      check(again == value, $sformatf(
            "read-only %h changed from %h to %h by a write", read_only[i], value, again));
    end
    regs_expect(PHC_R_ID, 32'h5048_4301, "ID after writes");
    regs_expect(PHC_R_STATUS, REGS_STATUS_RUN, "STATUS after writes");
    regs_put(PHC_R_DEBT, 32'hffff_ffff, 4'hf);
    apb_read(PHC_R_DEBT, value);
    check((value & ~32'h1f1f) == '0, $sformatf("DEBT %h: bits outside the fields are set", value));

    // write-only and write-1-to-clear words
    regs_put(PHC_R_CNT_CTRL, 32'hffff_fffe, 4'hf);
    regs_expect(PHC_R_CNT_CTRL, 32'h0, "CNT_CTRL after a write");
    regs_put(PHC_R_ERR, 32'h0, 4'hf);
    regs_expect(PHC_R_ERR, 32'h0, "ERR after writing zero");

    // every writable word: all ones, all zeros, then one byte lane at a time
    foreach (addrs[k]) begin
      bit [11:0] addr = 12'(addrs[k]);
      bit [31:0] ones = addr == PHC_R_CTRL ? ~REGS_START_BIT : 32'hffff_ffff;
      bit [31:0] expected = '0;
      regs_put(addr, ones, 4'hf);
      regs_expect(addr, mask[addrs[k]], "all ones");
      regs_put(addr, 32'h0, 4'hf);
      regs_expect(addr, 32'h0, "all zeros");
      for (int lane = 0; lane < 4; lane++) begin
        regs_put(addr, ones, 4'(1 << lane));
        expected |= mask[addrs[k]] & regs_lanes(4'(1 << lane));
        regs_expect(addr, expected, $sformatf("ones with strobe lane %0d", lane));
      end
      regs_put(addr, 32'h0, 4'b0101);
      regs_expect(addr, mask[addrs[k]] & 32'hff00_ff00, "zeros with strobes 0101");
      regs_put(addr, reset[addrs[k]], 4'hf);
    end

    // random writes and byte strobes against a shadow copy
    foreach (addrs[k]) apb_read(12'(addrs[k]), shadow[addrs[k]]);
    repeat (3000) begin
      int addr = addrs[$urandom_range(addrs.size()-1)];
      if (percent(60)) begin
        bit [31:0] data = $urandom & ~REGS_START_BIT;
        bit [ 3:0] strb = 4'($urandom);
        bit [31:0] lanes = regs_lanes(strb) & mask[addr];
        regs_put(12'(addr), data, strb);
        shadow[addr] = (shadow[addr] & ~lanes) | (data & lanes);
      end else begin
        regs_expect(12'(addr), shadow[addr], "random read-back");
      end
    end
    foreach (addrs[k]) regs_expect(12'(addrs[k]), shadow[addrs[k]], "final read-back");
    foreach (addrs[k]) regs_put(12'(addrs[k]), reset[addrs[k]], 4'hf);
  endtask

  // error flags
  task automatic regs_orphan_beat(int pc);
    @(negedge clk);
    if (pc == 0) force rdata_valid = 2'b01;
    else force rdata_valid = 2'b10;
    @(negedge clk);
    release rdata_valid;
    repeat (4) @(posedge clk);
  endtask

  task automatic regs_decerr(bit write);
    phc_axi_burst burst = unit_burst(
        write, 8'($urandom_range(255)), {2'($urandom_range(3, 1)), 30'($urandom)}
    );
    if (write) master.queue_write(burst);
    else master.queue_read(burst);
    await(burst);
    repeat (4) @(posedge clk);
  endtask

  task automatic regs_test_w1c();
    bit [31:0] unused;
    bit error;
    traffic.random_windows(2, 32'h1_0000);
    regs_expect(PHC_R_ERR, 32'h0, "ERR at start");

    // apb error
    regs_bus(1'b0, 12'h500, 32'h0, 4'h0, unused, error);
    check(error, "read of 0x500 gave no PSLVERR");
    regs_expect(PHC_R_ERR, 32'h8, "ERR after PSLVERR");
    regs_put(PHC_R_ERR, 32'h0, 4'hf);
    regs_expect(PHC_R_ERR, 32'h8, "ERR after writing 0");
    regs_put(PHC_R_ERR, 32'hffff_fff7, 4'hf);
    regs_expect(PHC_R_ERR, 32'h8, "ERR after writing 1 to the clear bits only");
    regs_put(PHC_R_ERR, 32'hffff_ffff, 4'b1110);
    regs_expect(PHC_R_ERR, 32'h8, "ERR after writing 1 with PSTRB[0] low");
    regs_put(PHC_R_ERR, 32'h8, 4'b0001);
    regs_expect(PHC_R_ERR, 32'h0, "ERR after writing 1 to PSLVERR");

    // axi decode errors, read and write
    for (int write = 0; write < 2; write++) begin
      regs_decerr(write[0]);
      regs_expect(PHC_R_ERR, 32'h4, $sformatf("ERR after a DECERR %s", write != 0 ? "write" : "read"));
      regs_put(PHC_R_ERR, 32'hffff_fffb, 4'hf);
      regs_expect(PHC_R_ERR, 32'h4, "ERR after writing 0 to DECERR");
      regs_put(PHC_R_ERR, 32'h4, 4'hf);
      regs_expect(PHC_R_ERR, 32'h0, "ERR after writing 1 to DECERR");
    end

    // a read beat from the PHY with no read issued
    wait_idle();
    repeat (100) @(posedge clk);
    regs_orphan_beat(0);
    regs_expect(PHC_R_ERR, 32'h1, "ERR after an orphan beat on PC0");
    regs_orphan_beat(1);
    regs_expect(PHC_R_ERR, 32'h3, "ERR after an orphan beat on PC1");
    regs_put(PHC_R_ERR, 32'h0, 4'hf);
    regs_expect(PHC_R_ERR, 32'h3, "ERR after writing 0 to both orphan bits");
    regs_put(PHC_R_ERR, 32'h1, 4'hf);
    regs_expect(PHC_R_ERR, 32'h2, "ERR after clearing ORPHAN_PC0");
    regs_put(PHC_R_ERR, 32'h2, 4'hf);
    regs_expect(PHC_R_ERR, 32'h0, "ERR after clearing ORPHAN_PC1");

    // all four, then cleared in two steps
    regs_orphan_beat(0);
    regs_orphan_beat(1);
    regs_decerr(1'b0);
    regs_bus(1'b1, 12'hffc, 32'h0, 4'hf, unused, error);
    check(error, "write of 0xffc gave no PSLVERR");
    regs_expect(PHC_R_ERR, 32'hf, "ERR with every event");
    regs_put(PHC_R_ERR, 32'h5, 4'hf);
    regs_expect(PHC_R_ERR, 32'ha, "ERR after clearing bits 0 and 2");
    regs_put(PHC_R_ERR, 32'ha, 4'hf);
    regs_expect(PHC_R_ERR, 32'h0, "ERR after clearing bits 1 and 3");

    // dropped beats leave later traffic intact
    backpressure(10, 90);
    run_bursts(300, 8, 2);
    wait_idle();
    regs_expect(PHC_R_ERR, 32'h0, "ERR after clean traffic");
  endtask

  // refresh counters against the device models
  task automatic regs_dev_counts(output int unsigned count[2][4]);
    count[0] = '{
        u_dev0.row_count[PHC_ROW_REFAB],
        u_dev0.row_count[PHC_ROW_REFPB],
        u_dev0.row_count[PHC_ROW_PRE],
        u_dev0.row_count[PHC_ROW_PREA]
    };
    count[1] = '{
        u_dev1.row_count[PHC_ROW_REFAB],
        u_dev1.row_count[PHC_ROW_REFPB],
        u_dev1.row_count[PHC_ROW_PRE],
        u_dev1.row_count[PHC_ROW_PREA]
    };
  endtask

  // row hits to one bank of each pseudo-channel, so refresh has to close it
  task automatic regs_hit_stream(int count);
    int row = $urandom_range(32767);
    for (int i = 0; i < count; i++) begin
      bit write = percent(30);
      phc_axi_burst burst = unit_burst(
          write, 8'($urandom_range(15)), mode0_addr(i % 2, 1, 2, row, $urandom_range(15))
      );
      if (write) master.queue_write(burst);
      else master.queue_read(burst);
      while (master.pending() >= 8) @(posedge clk);
    end
  endtask

  task automatic regs_counter_window(
      int mode, int postpone, int pull_in, int cont_enable, int cont_on, int cont_off, int hits,
      output bit [31:0] count[2][REGS_CNT_WORDS], output int unsigned delta[2][4]);
    int unsigned start_count[2][4];
    int unsigned end_count  [2][4];
    apb_write(PHC_R_CNT_CTRL, 32'h1);
    regs_read_counters(count);
    for (int pc = 0; pc < 2; pc++)
      check(count[pc].or() == 0, $sformatf("PC%0d counters %p after a clear", pc, count[pc]));
    regs_dev_counts(start_count);

    set_refresh(mode, 1, postpone, pull_in, cont_enable, cont_on, cont_off);
    load_refresh(mode, postpone);
    repeat (1500) @(posedge clk);
    backpressure(10, 90);
    run_bursts(500, 8, 2);
    regs_hit_stream(hits);
    wait_idle();
    repeat (3000) @(posedge clk);
    run_bursts(200, 4, 20);
    wait_idle();
    regs_quiet();

    regs_dev_counts(end_count);
    regs_read_counters(count);
    for (int pc = 0; pc < 2; pc++)
      for (int k = 0; k < 4; k++) delta[pc][k] = end_count[pc][k] - start_count[pc][k];
    for (int pc = 0; pc < 2; pc++)
      $display(
          "regs_counters mode %0d P %0d pull-in %0d PC%0d: counters %p, device REFab %0d REFpb %0d PRE %0d PREA %0d",
          mode,
          postpone,
          pull_in,
          pc,
          count[pc],
          delta[pc][0],
          delta[pc][1],
          delta[pc][2],
          delta[pc][3]
      );
  endtask

  // all-bank windows: the two switches of a window add one PREA each
  task automatic regs_check_all_bank(string tag, bit [31:0] count[2][REGS_CNT_WORDS],
                                     int unsigned delta[2][4], int pull_in);
    for (int pc = 0; pc < 2; pc++) begin
      check(count[pc][0] == delta[pc][0] && count[pc][1] == delta[pc][1] && delta[pc][0] > 0,
            $sformatf(
            "%s PC%0d: REFAB %0d REFPB %0d, device %0d and %0d",
            tag,
            pc,
            count[pc][0],
            count[pc][1],
            delta[pc][0],
            delta[pc][1]
            ));
      check(count[pc][2] + 2 == delta[pc][3], $sformatf(
            "%s PC%0d: FORCE %0d, device PREA %0d of which 2 from switches",
            tag,
            pc,
            count[pc][2],
            delta[pc][3]
            ));
      if (pull_in == 0)
        check(count[pc][3] == 0, $sformatf(
              "%s PC%0d: PULLIN %0d with pull-in bound 0", tag, pc, count[pc][3]));
      else
        check(count[pc][3] >= pull_in && count[pc][3] <= count[pc][0], $sformatf(
              "%s PC%0d: PULLIN %0d, expected %0d to REFAB (%0d)",
              tag,
              pc,
              count[pc][3],
              pull_in,
              count[pc][0]
              ));
      check(count[pc][4] == 0, $sformatf(
            "%s PC%0d: CONT %0d with continuous mode off", tag, pc, count[pc][4]));
    end
  endtask

  task automatic regs_test_counters();
    bit [31:0] count[2][REGS_CNT_WORDS];
    bit [31:0] again[2][REGS_CNT_WORDS];
    int unsigned delta[2][4];
    traffic.random_windows(3, 32'h1_0000);
    regs_quiet();

    // per-bank, continuous mode from a debt of one and no pull-in, so every REFpb follows one entry
    regs_counter_window(int'(PHC_REF_PER_BANK), 8, 0, 1, 1, 0, 800, count, delta);
    for (int pc = 0; pc < 2; pc++) begin
      check(count[pc][0] == delta[pc][0] && count[pc][1] == delta[pc][1] && delta[pc][1] > 0,
            $sformatf(
            "per-bank PC%0d: REFAB %0d REFPB %0d, device %0d and %0d",
            pc,
            count[pc][0],
            count[pc][1],
            delta[pc][0],
            delta[pc][1]
            ));
      check(count[pc][3] == 0, $sformatf(
            "per-bank PC%0d: PULLIN %0d with pull-in bound 0", pc, count[pc][3]));
      check(count[pc][4] == delta[pc][1], $sformatf(
            "per-bank PC%0d: CONT %0d, expected one entry per REFpb (%0d)",
            pc,
            count[pc][4],
            delta[pc][1]
            ));
      check(count[pc][2] <= delta[pc][2], $sformatf(
            "per-bank PC%0d: FORCE %0d above the PRE count %0d", pc, count[pc][2], delta[pc][2]));
    end

    // per-bank with pull-in and no continuous mode; an idle start pulls in four REFpb at once
    regs_counter_window(int'(PHC_REF_PER_BANK), 8, 4, 0, 6, 1, 200, count, delta);
    for (int pc = 0; pc < 2; pc++) begin
      check(count[pc][0] == delta[pc][0] && count[pc][1] == delta[pc][1] && delta[pc][1] > 0,
            $sformatf(
            "per-bank pull-in PC%0d: REFAB %0d REFPB %0d, device %0d and %0d",
            pc,
            count[pc][0],
            count[pc][1],
            delta[pc][0],
            delta[pc][1]
            ));
      check(count[pc][3] >= 4 && count[pc][3] <= count[pc][1], $sformatf(
            "per-bank pull-in PC%0d: PULLIN %0d, expected 4 to REFPB (%0d)",
            pc,
            count[pc][3],
            count[pc][1]
            ));
      check(count[pc][4] == 0, $sformatf(
            "per-bank pull-in PC%0d: CONT %0d with continuous mode off", pc, count[pc][4]));
      check(count[pc][2] <= delta[pc][2], $sformatf(
            "per-bank pull-in PC%0d: FORCE %0d above the PRE count %0d",
            pc,
            count[pc][2],
            delta[pc][2]
            ));
    end

    // all-bank without pull-in; row hits make refresh close the bank with PREA
    regs_counter_window(int'(PHC_REF_ALL_BANK), 2, 0, 0, 2, 1, 1500, count, delta);
    regs_check_all_bank("all-bank", count, delta, 0);
    for (int pc = 0; pc < 2; pc++)
      check(delta[pc][3] > 2, $sformatf("all-bank PC%0d: no forced close in the window", pc));

    // clear control
    apb_write(PHC_R_CNT_CTRL, 32'h0);
    regs_put(PHC_R_CNT_CTRL, 32'h1, 4'b1110);
    regs_put(PHC_R_CNT_CTRL, 32'hffff_fffe, 4'hf);
    regs_expect(PHC_R_CNT_CTRL, 32'h0, "CNT_CTRL");
    regs_read_counters(again);
    check(again == count, $sformatf("counters %p changed to %p without a clear", count, again));
    regs_put(PHC_R_CNT_CTRL, 32'h1, 4'b0001);
    regs_read_counters(again);
    for (int pc = 0; pc < 2; pc++)
      check(again[pc].or() == 0, $sformatf("PC%0d counters %p after a clear", pc, again[pc]));
  endtask

  // all-bank refresh with a pull-in bound above one, against the device retention check
  task automatic regs_test_pullin_gap();
    bit [31:0] count[2][REGS_CNT_WORDS];
    int unsigned delta[2][4];
    traffic.random_windows(3, 32'h1_0000);
    regs_quiet();
    regs_counter_window(int'(PHC_REF_ALL_BANK), 2, 4, 0, 2, 1, 800, count, delta);
    regs_check_all_bank("all-bank pull-in", count, delta, 4);
  endtask

  // unmapped offsets and refused switches
  task automatic regs_test_pslverr();
    bit [31:0] snapshot[int];
    bit [31:0] value;
    bit error;
    int unmapped_reads = 0;
    int bad_reads = 0;
    int bad_writes = 0;
    int mapped_errors = 0;
    string first_bad;
    regs_quiet();

    // reads of every offset
    for (int addr = 0; addr < 4096; addr++) begin
      regs_bus(1'b0, 12'(addr), 32'h0, 4'h0, value, error);
      if (regs_mapped(12'(addr))) begin
        if (error) begin
          mapped_errors++;
          if (first_bad == "") first_bad = $sformatf("mapped read %h gave PSLVERR", addr);
        end
        if (addr != int'(PHC_R_ERR)) snapshot[addr] = value;
      end else begin
        unmapped_reads++;
        if (!error || value != 32'h0) begin
          bad_reads++;
          if (first_bad == "")
            first_bad = $sformatf("read %h: pslverr %0d data %h", addr, error, value);
        end
      end
    end
    check(bad_reads == 0 && mapped_errors == 0, $sformatf(
          "%0d of %0d unmapped reads without PSLVERR and zero data, %0d mapped reads with PSLVERR (%s)",
          bad_reads,
          unmapped_reads,
          mapped_errors,
          first_bad
          ));
    regs_expect(PHC_R_ERR, 32'h8, "ERR after unmapped reads");
    regs_put(PHC_R_ERR, 32'hf, 4'hf);

    // writes to every unmapped offset change nothing
    first_bad = "";
    for (int addr = 0; addr < 4096; addr++) begin
      if (regs_mapped(12'(addr))) continue;
      regs_bus(1'b1, 12'(addr), $urandom, 4'hf, value, error);
      if (!error || value != 32'h0) begin
        bad_writes++;
        if (first_bad == "")
          first_bad = $sformatf("write %h: pslverr %0d data %h", addr, error, value);
      end
    end
    check(bad_writes == 0, $sformatf(
          "%0d unmapped writes without PSLVERR (%s)", bad_writes, first_bad));
    foreach (snapshot[addr]) begin
      apb_read(12'(addr), value);
      if (addr == int'(PHC_R_DEBT)) continue;
      check(value == snapshot[addr], $sformatf(
            "%h changed from %h to %h by writes to unmapped offsets", addr, snapshot[addr], value));
    end
    regs_expect(PHC_R_ERR, 32'h8, "ERR after unmapped writes");
    regs_put(PHC_R_ERR, 32'hf, 4'hf);

    // start to point 3, given and stored
    regs_bus(1'b1, PHC_R_CTRL, 32'h103, 4'hf, value, error);
    check(error && value == 0, $sformatf("START to point 3: pslverr %0d data %h", error, value));
    regs_expect(PHC_R_CTRL, 32'h0, "CTRL after a refused START to point 3");
    regs_put(PHC_R_CTRL, 32'h3, 4'hf);
    regs_bus(1'b1, PHC_R_CTRL, 32'h100, 4'b0010, value, error);
    check(error, "START with the stored target 3 gave no PSLVERR");
    regs_expect(PHC_R_CTRL, 32'h3, "CTRL after a refused START to the stored point 3");
    regs_put(PHC_R_CTRL, 32'h101, 4'b0001);
    regs_expect(PHC_R_CTRL, 32'h1, "CTRL after START with PSTRB[1] low");
    repeat (200) @(posedge clk);
    regs_expect(PHC_R_STATUS, REGS_STATUS_RUN, "STATUS after refused and unseen STARTs");
    regs_expect(PHC_R_ERR, 32'h8, "ERR after a refused START");
    regs_put(PHC_R_ERR, 32'hf, 4'hf);
    regs_put(PHC_R_CTRL, 32'h0, 4'hf);

    // start while a switch is pending
    apb_write(PHC_R_CTRL, 32'h101);
    regs_bus(1'b1, PHC_R_CTRL, 32'h102, 4'hf, value, error);
    check(error, "START during a switch gave no PSLVERR");
    regs_expect(PHC_R_CTRL, 32'h1, "CTRL after a START refused during a switch");
    apb_read(PHC_R_STATUS, value);
    check(value[3], $sformatf("STATUS %h: SWITCH_BUSY low right after START", value));
    regs_bus(1'b1, PHC_R_CTRL, 32'h100, 4'hf, value, error);
    check(error, "second START during a switch gave no PSLVERR");
    begin
      int waited = 0;
      do begin
        repeat (32) @(posedge clk);
        waited += 32;
        apb_read(PHC_R_STATUS, value);
      end while (value[3] && waited < SWITCH_TIMEOUT);
    end
    repeat (2000) @(posedge clk);
    apb_read(PHC_R_STATUS, value);
    check(value == 32'h405 && point == 2'd1, $sformatf(
          "STATUS %h, clock point %0d after one accepted START to point 1", value, point));
    regs_expect(PHC_R_ERR, 32'h8, "ERR after STARTs refused during a switch");
    switch_point(0);
  endtask

  // an access in the first cycle after the internal reset ends
  task automatic regs_phase(bit select, bit enable, bit write, bit [11:0] addr, bit [31:0] data);
    apb.psel <= select;
    apb.penable <= enable;
    apb.pwrite <= write;
    apb.paddr <= addr;
    apb.pwdata <= write ? data : 32'h0;
    apb.pstrb <= write ? 4'hf : 4'h0;
    apb.pprot <= 3'd0;
  endtask

  task automatic regs_sample(output bit ready, output bit error, output bit [31:0] data);
    #1;
    ready = apb.pready;
    error = apb.pslverr;
    data  = apb.prdata;
  endtask

  task automatic regs_reset_assert();
    rst_n = 1'b0;
    master.reset_drop();
    sb.clear();
    sb.mem.pattern_valid = 1'b1;
    phc_dev_pkg::table_store_reset();
    reset_guard = 1'b1;
    dev_pull_in = int'(PHC_CFG_RST_REF_PULL);
    dev_refresh_cfg(phc_dev_pkg::REF_PER_BANK, int'(PHC_CFG_RST_REF_POST));
  endtask

  // setup and access pairs while rst_n is low
  task automatic regs_reset_accesses(int pairs, string tag);
    bit ready;
    bit error;
    bit [31:0] data;
    repeat (pairs) begin
      @(negedge clk);
      regs_phase(1'b1, 1'b0, 1'b0, PHC_R_ID, 32'h0);
      @(negedge clk);
      regs_phase(1'b1, 1'b1, 1'b0, PHC_R_ID, 32'h0);
      regs_sample(ready, error, data);
      check(!ready, $sformatf("%s: PREADY high while rst_n is low", tag));
    end
  endtask

  task automatic regs_test_first_cycle();
    bit ready;
    bit error;
    bit [31:0] data;
    bit [31:0] value;

    // an answered access cut by the reset
    @(negedge clk);
    regs_phase(1'b1, 1'b0, 1'b0, PHC_R_ID, 32'h0);
    @(negedge clk);
    regs_phase(1'b1, 1'b1, 1'b0, PHC_R_ID, 32'h0);
    regs_sample(ready, error, data);
    check(ready && !error && data == 32'h5048_4301, $sformatf(
          "access before the reset: ready %0d error %0d data %h", ready, error, data));
    #500;
    regs_reset_assert();
    regs_sample(ready, error, data);
    check(!ready, "PREADY stays high after rst_n falls");
    regs_reset_accesses(3, "first reset");

    // access phase in the last cycle of the internal reset, held into the first cycle after release
    @(negedge clk);
    regs_phase(1'b1, 1'b0, 1'b0, PHC_R_ID, 32'h0);
    #300 rst_n = 1'b1;
    @(negedge clk);
    regs_phase(1'b1, 1'b1, 1'b0, PHC_R_ID, 32'h0);
    regs_sample(ready, error, data);
    check(!ready, "PREADY high in the cycle before the internal reset is released");
    @(negedge clk);
    regs_sample(ready, error, data);
    check(ready && !error && data == 32'h5048_4301, $sformatf(
          "access phase held into the first cycle after release: ready %0d error %0d data %h", ready,
          error, data));

    // the next access, back to back
    @(negedge clk);
    regs_phase(1'b1, 1'b0, 1'b0, PHC_R_ID, 32'h0);
    @(negedge clk);
    regs_phase(1'b1, 1'b1, 1'b0, PHC_R_ID, 32'h0);
    regs_sample(ready, error, data);
    check(ready && !error && data == 32'h5048_4301, $sformatf(
          "access after the held one: ready %0d error %0d data %h", ready, error, data));
    @(negedge clk);
    regs_phase(1'b0, 1'b0, 1'b0, 12'h0, 32'h0);

    // read in the first cycle after release, during initialization
    repeat (40) @(posedge clk);
    #700;
    regs_reset_assert();
    regs_reset_accesses(2, "second reset");
    @(negedge clk);
    regs_phase(1'b0, 1'b0, 1'b0, 12'h0, 32'h0);
    #300 rst_n = 1'b1;
    @(negedge clk);
    regs_phase(1'b1, 1'b0, 1'b0, PHC_R_ID, 32'h0);
    @(negedge clk);
    regs_phase(1'b1, 1'b1, 1'b0, PHC_R_ID, 32'h0);
    regs_sample(ready, error, data);
    check(ready && !error && data == 32'h5048_4301, $sformatf(
          "read in the first cycle after release: ready %0d error %0d data %h", ready, error, data
          ));
    @(negedge clk);
    regs_phase(1'b0, 1'b0, 1'b0, 12'h0, 32'h0);
    regs_bus(1'b1, PHC_R_CTRL, 32'h101, 4'hf, value, error);
    check(error && value == 32'h0, $sformatf(
          "START during initialization: pslverr %0d data %h", error, value));
    apb_read(PHC_R_STATUS, value);
    check(value[2:0] == 3'b000 && value[11:8] <= 4'd1, $sformatf(
          "STATUS %h early in initialization", value));

    // write in the first cycle after release
    repeat (100) @(posedge clk);
    #1100;
    regs_reset_assert();
    regs_reset_accesses(2, "third reset");
    @(negedge clk);
    regs_phase(1'b0, 1'b0, 1'b0, 12'h0, 32'h0);
    #300 rst_n = 1'b1;
    @(negedge clk);
    regs_phase(1'b1, 1'b0, 1'b1, regs_tbl_addr(2, 35), 32'ha5);
    @(negedge clk);
    regs_phase(1'b1, 1'b1, 1'b1, regs_tbl_addr(2, 35), 32'ha5);
    regs_sample(ready, error, data);
    check(ready && !error && data == 32'h0, $sformatf(
          "write in the first cycle after release: ready %0d error %0d data %h", ready, error, data
          ));
    @(negedge clk);
    regs_phase(1'b0, 1'b0, 1'b0, 12'h0, 32'h0);
    wait_init();
    regs_expect(regs_tbl_addr(2, 35), 32'ha5, "TBL2.MR7 written in the first cycle after release");
    regs_expect(PHC_R_STATUS, REGS_STATUS_RUN, "STATUS after initialization");
    regs_expect(PHC_R_ERR, 32'h0, "ERR after the reset");
  endtask

  // An access whose setup phase lies in the cycle in which rst_n rises. Its access phase lasts with
  // PREADY low until the internal reset is released, at the second clock edge after the rise, and
  // the access completes in the first cycle after the release.
  task automatic regs_release_access(bit rise_first, bit write, bit [11:0] addr, bit [31:0] data,
                                     bit [31:0] expected, string tag);
    bit ready;
    bit error;
    bit [31:0] value;
    int waited = 0;
    @(negedge clk);
    regs_phase(1'b0, 1'b0, 1'b0, 12'h0, 32'h0);
    regs_reset_assert();
    init_hold_arm();
    repeat ($urandom_range(12, 3)) @(posedge clk);

    // rst_n rises before or after the setup phase is driven, in the same cycle
    if (rise_first) begin
      @(posedge clk);
      #($urandom_range(1400, 100));
      rst_n = 1'b1;
      @(negedge clk);
      regs_phase(1'b1, 1'b0, write, addr, data);
    end else begin
      @(negedge clk);
      regs_phase(1'b1, 1'b0, write, addr, data);
      #($urandom_range(1400, 100));
      rst_n = 1'b1;
    end
    @(negedge clk);
    regs_phase(1'b1, 1'b1, write, addr, data);
    regs_sample(ready, error, value);
    check(!ready, $sformatf("%s: PREADY high in the first access cycle, inside the internal reset",
                            tag));
    do begin
      @(negedge clk);
      waited++;
      regs_sample(ready, error, value);
    end while (!ready && waited < 20);
    $display("[%0d] %s: access phase of %0d cycles, pslverr %0d data %h", cycle_count, tag,
             waited + 1, error, value);
    check(ready && waited == 1 && !error && value == expected, $sformatf(
          "%s: done %0d cycles after the first access cycle, expected 1, ready %0d pslverr %0d data %h, expected %h",
          tag, waited, ready, error, value, expected));
    @(negedge clk);
    regs_phase(1'b0, 1'b0, 1'b0, 12'h0, 32'h0);
    init_hold_write();
    wait_init();
  endtask

  // reads of ID and a table write across the release, at point 0 and from point 1
  task automatic regs_test_access_across_release();
    bit [7:0] mode_value = 8'($urandom_range(255, 1));
    regs_release_access(1'b1, 1'b0, PHC_R_ID, 32'h0, PHC_ID_VALUE,
                        "read, rst_n before the setup drive");
    regs_expect(PHC_R_ID, PHC_ID_VALUE, "ID after the first reset");
    regs_release_access(1'b0, 1'b0, PHC_R_ID, 32'h0, PHC_ID_VALUE,
                        "read, rst_n after the setup drive");
    switch_point(1);
    regs_release_access(seed % 2 == 1, 1'b1, regs_tbl_addr(2, 35), 32'(mode_value), 32'h0,
                        "write of TBL2.MR7 from point 1");
    regs_expect(regs_tbl_addr(2, 35), 32'(mode_value), "TBL2.MR7 written across the release");
    regs_expect(PHC_R_STATUS, REGS_STATUS_RUN, "STATUS after initialization");
    regs_expect(PHC_R_ERR, 32'h0, "ERR after the resets");
  endtask

  // header against the hardware and the specification
  task automatic regs_test_header();
    regs_field_t fields[$];
    string diff;
    bit [31:0] value;
    regs_spec_fields(fields);

    // register offsets
    for (int i = 0; i < phc_hdr_reg_count(); i++) begin
      int spec = regs_spec_offset(phc_hdr_reg_name(i));
      if (spec != phc_hdr_reg_offset(i))
        diff = {
          diff, $sformatf(" %s header %h spec %h", phc_hdr_reg_name(i), phc_hdr_reg_offset(i), spec)
        };
    end
    foreach (fields[i])
      if (phc_hdr_offset_of(fields[i].reg_name) < 0)
        diff = {diff, " missing register ", fields[i].reg_name};
    check(diff == "", {"header register offsets:", diff});

    // field positions
    diff = "";
    for (int i = 0; i < phc_hdr_field_count(); i++) begin
      int k = regs_find_field(fields, phc_hdr_field_reg(i), phc_hdr_field_name(i));
      bit [31:0] mask = phc_hdr_field_mask(i);
      if (k < 0)
        diff = {diff, $sformatf(" %s.%s not in spec", phc_hdr_field_reg(i), phc_hdr_field_name(i))};
      else if (mask != regs_field_mask(fields[k]) || phc_hdr_field_shift(i) != fields[k].shift)
        diff = {
          diff,
          $sformatf(
              " %s.%s header shift %0d mask %h, spec %0d %h",
              phc_hdr_field_reg(
                  i
              ),
              phc_hdr_field_name(
                  i
              ),
              phc_hdr_field_shift(
                  i
              ),
              mask,
              fields[k].shift,
              regs_field_mask(
                  fields[k]
              )
          )
        };
    end
    foreach (fields[k]) begin
      bit found = 1'b0;
      for (int i = 0; i < phc_hdr_field_count(); i++)
      if (phc_hdr_field_reg(i) == fields[k].reg_name && phc_hdr_field_name(i) == fields[k].name)
        found = 1'b1;
      if (!found) diff = {diff, " missing field ", fields[k].reg_name, ".", fields[k].name};
    end
    check(diff == "", {"header fields:", diff});

    // table and counter layout, codes
    diff = "";
    if (phc_hdr_tbl_words() != REGS_TBL_WORDS)
      diff = {diff, $sformatf(" table words %0d", phc_hdr_tbl_words())};
    if (phc_hdr_tbl_reset_fields() != REGS_TBL_FIELDS)
      diff = {diff, $sformatf(" table reset fields %0d", phc_hdr_tbl_reset_fields())};
    for (int i = 0; i < phc_hdr_tbl_count(); i++) begin
      int index = phc_hdr_tbl_index(i);
      if (regs_tbl_name(index) != phc_hdr_tbl_name(i))
        diff = {diff, $sformatf(" field %s at index %0d", phc_hdr_tbl_name(i), index)};
    end
    for (int index = 0; index < REGS_TBL_WORDS; index++) begin
      if (phc_hdr_tbl_width(index) != regs_tbl_width(index))
        diff = {
          diff,
          $sformatf(
              " %s width header %0d spec %0d",
              regs_tbl_name(
                  index
              ),
              phc_hdr_tbl_width(
                  index
              ),
              regs_tbl_width(
                  index
              )
          )
        };
      for (int table_point = 0; table_point < 3; table_point++)
      if (phc_hdr_tbl_offset(table_point, index) != int'(regs_tbl_addr(table_point, index)))
        diff = {
          diff,
          $sformatf(
              " TBL%0d.%s offset %h",
              table_point,
              regs_tbl_name(
                  index
              ),
              phc_hdr_tbl_offset(
                  table_point, index
              )
          )
        };
    end
    for (int number = 0; number < 8; number++)
      if (phc_hdr_tbl_mr_index(number) != REGS_TBL_FIELDS + number)
        diff = {diff, $sformatf(" MR%0d index %0d", number, phc_hdr_tbl_mr_index(number))};
    if (phc_hdr_cnt_count() != REGS_CNT_WORDS)
      diff = {diff, $sformatf(" %0d counters", phc_hdr_cnt_count())};
    for (int pc = 0; pc < 2; pc++)
      for (int k = 0; k < REGS_CNT_WORDS; k++)
        if (phc_hdr_cnt_offset(pc, k) != int'(regs_cnt_addr(pc, k)))
          diff = {diff, $sformatf(" counter %0d of PC%0d at %h", k, pc, phc_hdr_cnt_offset(pc, k))};
    for (int mode = 0; mode < 3; mode++)
      if (phc_hdr_ref_mode(mode) != mode) diff = {diff, $sformatf(" refresh mode %0d", mode)};
    if (phc_hdr_id_value() != 32'h5048_4301) diff = {diff, $sformatf(" ID %h", phc_hdr_id_value())};
    check(diff == "", {"header layout:", diff});

    // reset values read through the header
    diff = "";
    for (int i = 0; i < phc_hdr_field_count(); i++) begin
      if (phc_hdr_field_has_reset(i) == 0) continue;
      apb_read(12'(phc_hdr_offset_of(phc_hdr_field_reg(i))), value);
      value = (value & phc_hdr_field_mask(i)) >> phc_hdr_field_shift(i);
      if (value != phc_hdr_field_reset(i))
        diff = {
          diff,
          $sformatf(
              " %s.%s hw %0d header %0d",
              phc_hdr_field_reg(
                  i
              ),
              phc_hdr_field_name(
                  i
              ),
              value,
              phc_hdr_field_reset(
                  i
              )
          )
        };
    end
    check(diff == "", {"configuration reset values, hardware against header:", diff});
    for (int table_point = 0; table_point < 3; table_point++) begin
      diff = "";
      for (int index = 0; index < REGS_TBL_WORDS; index++) begin
        apb_read(12'(phc_hdr_tbl_offset(table_point, index)), value);
        if (value != phc_hdr_tbl_reset(table_point, index))
          diff = {
            diff,
            $sformatf(
                " %s hw %0d header %0d",
                regs_tbl_name(
                    index
                ),
                value,
                phc_hdr_tbl_reset(
                    table_point, index
                )
            )
          };
      end
      check(diff == "", {
            $sformatf("TBL%0d reset values, hardware against header:", table_point), diff});
    end
    apb_read(12'(phc_hdr_offset_of("ID")), value);
    check(value == phc_hdr_id_value(), $sformatf("ID %h, header %h", value, phc_hdr_id_value()));
    for (int pc = 0; pc < 2; pc++)
      for (int k = 0; k < REGS_CNT_WORDS; k++) begin
        bit error;
        regs_bus(1'b0, 12'(phc_hdr_cnt_offset(pc, k)), 32'h0, 4'h0, value, error);
        check(!error, $sformatf("counter %0d of PC%0d at the header offset gave PSLVERR", k, pc));
      end

    // write each read-write field through the header, read back at the specification offset
    diff = "";
    for (int i = 0; i < phc_hdr_field_count(); i++) begin
      int k = regs_find_field(fields, phc_hdr_field_reg(i), phc_hdr_field_name(i));
      bit [31:0] mask = phc_hdr_field_mask(i);
      bit [31:0] pattern = 32'h5a5a_5a5a ^ 32'(i);
      bit [31:0] written;
      if (k < 0 || fields[k].access != REGS_RW) continue;
      written = (pattern << phc_hdr_field_shift(i)) & mask;
      apb_write(12'(phc_hdr_offset_of(phc_hdr_field_reg(i))), written);
      apb_read(12'(regs_spec_offset(fields[k].reg_name)), value);
      if ((value & mask) != written || (value & regs_field_mask(fields[k])) != value)
        diff = {
          diff,
          $sformatf(
              " %s.%s wrote %h read %h", phc_hdr_field_reg(i), phc_hdr_field_name(i), written, value
          )
        };
      apb_write(12'(phc_hdr_offset_of(phc_hdr_field_reg(i))),
                32'(fields[k].reset) << fields[k].shift);
    end
    check(diff == "", {"configuration fields written through the header:", diff});

    // writable bits of every register against the header masks
    diff = "";
    for (int i = 0; i < phc_hdr_reg_count(); i++) begin
      bit [31:0] header_bits = '0;
      bit [31:0] reset_value = '0;
      bit any = 1'b0;
      for (int j = 0; j < phc_hdr_field_count(); j++) begin
        int k = regs_find_field(fields, phc_hdr_field_reg(j), phc_hdr_field_name(j));
        if (phc_hdr_field_reg(j) != phc_hdr_reg_name(i) || k < 0 || fields[k].access != REGS_RW)
          continue;
        header_bits |= phc_hdr_field_mask(j);
        reset_value |= 32'(fields[k].reset) << fields[k].shift;
        any = 1'b1;
      end
      if (!any) continue;
      apb_write(12'(phc_hdr_reg_offset(i)), phc_hdr_reg_name(i
                ) == "CTRL" ? ~REGS_START_BIT : 32'hffff_ffff);
      apb_read(12'(phc_hdr_reg_offset(i)), value);
      if (value != header_bits)
        diff = {
          diff, $sformatf(" %s writable %h header %h", phc_hdr_reg_name(i), value, header_bits)
        };
      apb_write(12'(phc_hdr_reg_offset(i)), reset_value);
    end
    check(diff == "", {"writable bits against the header:", diff});

    // table widths and offsets through the header
    for (int table_point = 0; table_point < 3; table_point++) begin
      diff = "";
      for (int index = 0; index < REGS_TBL_WORDS; index++) begin
        bit [31:0] ones = (32'd1 << phc_hdr_tbl_width(index)) - 32'd1;
        bit [31:0] marker = (32'(index) + 32'(table_point) * 7 + 1) & ones;
        apb_write(12'(phc_hdr_tbl_offset(table_point, index)), 32'hffff_ffff);
        apb_read(regs_tbl_addr(table_point, index), value);
        if (value != ones)
          diff = {diff, $sformatf(" %s ones %h header %h", regs_tbl_name(index), value, ones)};
        apb_write(12'(phc_hdr_tbl_offset(table_point, index)), marker);
      end
      for (int index = 0; index < REGS_TBL_WORDS; index++) begin
        bit [31:0] ones = (32'd1 << phc_hdr_tbl_width(index)) - 32'd1;
        bit [31:0] marker = (32'(index) + 32'(table_point) * 7 + 1) & ones;
        apb_read(regs_tbl_addr(table_point, index), value);
        if (value != marker)
          diff = {diff, $sformatf(" %s marker %h read %h", regs_tbl_name(index), marker, value)};
        apb_write(regs_tbl_addr(table_point, index), regs_tbl_reset(table_point, index));
      end
      check(diff == "", {$sformatf("TBL%0d written through the header:", table_point), diff});
    end
  endtask

`ifndef PHC_GATE
  // register events against a clear in the same cycle, seen on the register file's set and clear
  // inputs, which the gate-level netlist does not keep

  localparam longint CLEAR_RACE_LIMIT = 40_000;

  // event flags seen at each falling edge, so that a flag high at edge n acts at the next rising edge
  bit clear_race_watch;
  longint clear_race_edge;
  longint clear_race_access_edge;
  bit [1:0] clear_race_refpb[longint];
  bit [1:0] clear_race_pullin[longint];

  always @(negedge clk) begin
    clear_race_edge++;
    if (apb.psel && apb.penable) clear_race_access_edge = clear_race_edge;
    if (clear_race_watch) begin
      clear_race_refpb[clear_race_edge] = u_dut.phc_ref_cnt_refpb;
      clear_race_pullin[clear_race_edge] = u_dut.phc_ref_cnt_pullin;
    end
  end

  function automatic int clear_race_events(ref bit [1:0] flags[longint], input bit pc,
                                       longint from, longint to);
    int count = 0;
    for (longint n = from; n <= to; n++) if (flags.exists(n) && flags[n][pc]) count++;
    return count;
  endfunction

  // Counters are cleared by CNT_CTRL writes whose access phases follow each other every second cycle,
  // until a REFpb of PC0 lands in the cycle of a clear. That event must not be counted (Register map,
  // Counter registers). The REFPB and PULLIN counters of both pseudo-channels are then read at known
  // edges and compared with the events seen since the clear. The read data is taken before the rising
  // edge that ends the access, so it holds every event up to the falling edge before the access.
  task automatic regs_test_counter_clear_race();
    bit hit = 1'b0;
    longint clear_edge;
    longint waited = 0;
    bit [11:0] addr;
    bit [31:0] value;
    longint access_edge;
    int expected;

    backpressure(0, 100);
    wait_idle();
    clear_race_refpb.delete();
    clear_race_pullin.delete();
    clear_race_watch = 1'b1;
    @(negedge clk);
    while (!hit && waited < CLEAR_RACE_LIMIT) begin
      regs_phase(1'b1, 1'b0, 1'b1, PHC_R_CNT_CTRL, 32'h1);
      @(negedge clk);
      regs_phase(1'b1, 1'b1, 1'b1, PHC_R_CNT_CTRL, 32'h1);
      #1;
      clear_edge = clear_race_edge;
      hit = u_dut.phc_ref_cnt_refpb[0];
      @(negedge clk);
      waited += 2;
    end
    regs_phase(1'b0, 1'b0, 1'b0, 12'h0, 32'h0);
    check(hit, $sformatf("regs_counter_clear_race: no REFpb of PC0 met a clear in %0d cycles", waited));
    $display("regs_counter_clear_race: clear and REFpb of PC0 at edge %0d after %0d cycles", clear_edge,
             waited);

    for (int pc = 0; pc < 2; pc++) begin
      for (int k = 0; k < 2; k++) begin
        addr = 12'(32'(PHC_R_CNT_BASE) + 32'(PHC_R_CNT_STRIDE) * 32'(pc) +
                   (k == 0 ? 32'(PHC_R_CNT_REFPB) : 32'(PHC_R_CNT_PULLIN)));
        apb_read(addr, value);
        access_edge = clear_race_access_edge;
        expected = k == 0 ? clear_race_events(clear_race_refpb, 1'(pc), clear_edge + 1, access_edge - 1) :
            clear_race_events(clear_race_pullin, 1'(pc), clear_edge + 1, access_edge - 1);
        check(value == 32'(expected), $sformatf(
              "regs_counter_clear_race: CNT%0d.%s reads %0d at edge %0d, %0d events after the clear at edge %0d",
              pc, k == 0 ? "REFPB" : "PULLIN", value, access_edge, expected, clear_edge));
      end
    end
    clear_race_watch = 1'b0;
  endtask

  // An orphan beat on PC0 is placed at offsets around an ERR write of 1 to ORPHAN_PC0. A set in the
  // cycle of the clear, or later, leaves the bit set, and a set before it is cleared (Register map,
  // Control and status). The set cycle is taken from the register file's own set input, and the
  // offset that lands on the clear cycle must occur.
  task automatic regs_test_err_clear_race();
    bit coincided = 1'b0;
    bit [31:0] value;
    bit ready;
    bit error;
    bit [31:0] unused;

    backpressure(0, 100);
    wait_idle();
    repeat (50) @(posedge clk);
    for (int offset = -3; offset <= 3; offset++) begin
      longint set_edge = -1;
      longint clear_edge = -1;
      bit expect_set;

      regs_put(PHC_R_ERR, 32'hf, 4'hf);
      regs_expect(PHC_R_ERR, 32'h0, $sformatf("regs_err_clear_race offset %0d: ERR before", offset));
      @(negedge clk);

      // beat forced at edge 5, its set acts after edge 7, clear access phase at edge 7 + offset
      fork
        begin
          repeat (5) @(negedge clk);
          force rdata_valid = 2'b01;
          @(negedge clk);
          release rdata_valid;
        end
        begin
          repeat (6 + offset) @(negedge clk);
          regs_phase(1'b1, 1'b0, 1'b1, PHC_R_ERR, 32'h1);
          @(negedge clk);
          regs_phase(1'b1, 1'b1, 1'b1, PHC_R_ERR, 32'h1);
          regs_sample(ready, error, unused);
          check(ready && !error, $sformatf(
                "regs_err_clear_race offset %0d: clear ready %0d pslverr %0d", offset, ready, error));
          @(negedge clk);
          regs_phase(1'b0, 1'b0, 1'b0, 12'h0, 32'h0);
        end
        begin
          repeat (16) begin
            #1;
            if (u_dut.u_regs.phc_regs_err_set[0] && set_edge < 0) set_edge = clear_race_edge;
            if (u_dut.u_regs.phc_regs_err_clear[0] && clear_edge < 0) clear_edge = clear_race_edge;
            @(negedge clk);
          end
        end
      join
      repeat (4) @(posedge clk);
      apb_read(PHC_R_ERR, value);
      expect_set = set_edge >= clear_edge;
      if (set_edge == clear_edge) coincided = 1'b1;
      $display("regs_err_clear_race: offset %0d, set at edge %0d, clear at edge %0d, ERR %h",
               offset, set_edge, clear_edge, value);
      check(set_edge >= 0 && clear_edge >= 0, $sformatf(
            "regs_err_clear_race offset %0d: set or clear not seen", offset));
      check(value[0] == expect_set, $sformatf(
            "regs_err_clear_race offset %0d: ORPHAN_PC0 %0d with its set at edge %0d and the clear at edge %0d",
            offset, value[0], set_edge, clear_edge));
      check(value[3:1] == 3'b000, $sformatf(
            "regs_err_clear_race offset %0d: ERR %h has other bits set", offset, value));
    end
    check(coincided, "regs_err_clear_race: no offset put the set in the cycle of the clear");
    regs_put(PHC_R_ERR, 32'hf, 4'hf);
  endtask
`endif

  task automatic regs_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "regs_reset_values": fork regs_test_reset_values(); join
      "regs_access": fork regs_test_access(); join
      "regs_w1c": fork regs_test_w1c(); join
      "regs_counters": fork regs_test_counters(); join
      "regs_pslverr": fork regs_test_pslverr(); join
      "regs_first_cycle": fork regs_test_first_cycle(); join
      "regs_access_across_release": fork regs_test_access_across_release(); join
      "regs_header": fork regs_test_header(); join
      "regs_pullin_gap": fork regs_test_pullin_gap(); join
`ifndef PHC_GATE
      "regs_counter_clear_race": fork regs_test_counter_clear_race(); join
      "regs_err_clear_race": fork regs_test_err_clear_race(); join
`endif
      default: found = 1'b0;
    endcase
  endtask
