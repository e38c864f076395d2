// =============================================================================
// dnb_tests_regs.svh : register access tests
// =============================================================================

// Row state codes and array operations, which tb_top does not include itself
`include "dnb_entry_defs.vh"

// =============================================================================
// Register map of the interface specification
// =============================================================================
typedef enum {
  REG_RO,
  REG_RW,
  REG_RW1C,
  REG_WO
} reg_access_t;

typedef struct {
  bit [11:0]           offset;
  string               name;
  reg_access_t access;
  bit [31:0]           reset;
  bit [31:0]           writable;
} reg_info_t;

reg_info_t reg_map[$];
bit [31:0] reg_expect[bit [11:0]];
int unsigned reg_checks = 0;

function automatic void reg_add(bit [11:0] offset, string name, reg_access_t access,
                                bit [31:0] reset, bit [31:0] writable);
  reg_info_t info;
  info.offset   = offset;
  info.name     = name;
  info.access   = access;
  info.reset    = reset;
  info.writable = writable;
  reg_map.push_back(info);
endfunction

// Expected values as after the sweep: INIT_DONE set in STATUS and INT_STATUS
function automatic void reg_build_map();
  reg_map.delete();
  reg_add(DNB_REG_ID, "ID", REG_RO, DNB_ID_VALUE, 32'h0);
  reg_add(DNB_REG_VERSION, "VERSION", REG_RO, DNB_VERSION_VALUE, 32'h0);
  reg_add(DNB_REG_CTRL, "CTRL", REG_RW, DNB_CTRL_RESET, 32'h0000_0001);
  reg_add(DNB_REG_STATUS, "STATUS", REG_RO, 32'h0000_0003, 32'h0);
  reg_add(DNB_REG_PROFILE_EN, "PROFILE_EN", REG_RW, 32'h0, 32'h0000_0007);
  reg_add(DNB_REG_BANK_BIND, "BANK_BIND", REG_RW, 32'h0, 32'h0000_ffff);
  reg_add(DNB_REG_FAILSAFE, "FAILSAFE", REG_RW, DNB_FAILSAFE_RESET, 32'h0000_003f);
  reg_add(DNB_REG_MISS_ACTION0, "MISS_ACTION0", REG_RW, DNB_MISS_ACTION_RESET, '1);
  reg_add(DNB_REG_MISS_ACTION1, "MISS_ACTION1", REG_RW, DNB_MISS_ACTION_RESET, '1);
  reg_add(DNB_REG_MISS_ACTION2, "MISS_ACTION2", REG_RW, DNB_MISS_ACTION_RESET, '1);
  reg_add(DNB_REG_INT_STATUS, "INT_STATUS", REG_RW1C, 32'h0000_0001, 32'h0000_03ff);
  reg_add(DNB_REG_INT_ENABLE, "INT_ENABLE", REG_RW, 32'h0, 32'h0000_03ff);
  for (int w = 0; w < 5; w++) begin
    reg_add(DNB_REG_ENTRY_VALUE0 + 12'(4 * w), $sformatf("ENTRY_VALUE%0d", w), REG_RW, 32'h0, '1);
    reg_add(DNB_REG_ENTRY_MASK0 + 12'(4 * w), $sformatf("ENTRY_MASK%0d", w), REG_RW, 32'h0, '1);
  end
  reg_add(DNB_REG_ENTRY_META, "ENTRY_META", REG_RW, 32'h0, 32'h3fff_ffff);
  reg_add(DNB_REG_ENTRY_CMD, "ENTRY_CMD", REG_WO, 32'h0, 32'h0);
  reg_add(DNB_REG_ENTRY_STATUS, "ENTRY_STATUS", REG_RO, 32'h0, 32'h0);
  reg_add(DNB_REG_ACTION_DATA, "ACTION_DATA", REG_RW, 32'h0, '1);
  reg_add(DNB_REG_ACTION_CMD, "ACTION_CMD", REG_WO, 32'h0, 32'h0);
  reg_add(DNB_REG_ACTION_STATUS, "ACTION_STATUS", REG_RO, 32'h0, 32'h0);
  reg_add(DNB_REG_CODE_BOUNDS, "CODE_BOUNDS", REG_RW, 32'h0, '1);
  reg_add(DNB_REG_CODE_CMD, "CODE_CMD", REG_WO, 32'h0, 32'h0);
  reg_add(DNB_REG_CODE_STATUS, "CODE_STATUS", REG_RO, 32'h0, 32'h0);
  reg_add(DNB_REG_PHASE_CTRL, "PHASE_CTRL", REG_WO, 32'h0, 32'h0);

  // Rings
  reg_add(DNB_REG_CMD_BASE_LO, "CMD_BASE_LO", REG_RW, 32'h0, 32'hffff_ff80);
  reg_add(DNB_REG_CMD_BASE_HI, "CMD_BASE_HI", REG_RW, 32'h0, 32'h0000_00ff);
  reg_add(DNB_REG_CMD_SIZE, "CMD_SIZE", REG_RW, 32'h0, 32'h0000_07ff);
  reg_add(DNB_REG_CMD_PROD, "CMD_PROD", REG_RW, 32'h0, 32'h0000_03ff);
  reg_add(DNB_REG_CMD_CONS, "CMD_CONS", REG_RO, 32'h0, 32'h0);
  reg_add(DNB_REG_CPL_BASE_LO, "CPL_BASE_LO", REG_RW, 32'h0, 32'hffff_fff0);
  reg_add(DNB_REG_CPL_BASE_HI, "CPL_BASE_HI", REG_RW, 32'h0, 32'h0000_00ff);
  reg_add(DNB_REG_CPL_SIZE, "CPL_SIZE", REG_RW, 32'h0, 32'h0000_07ff);
  reg_add(DNB_REG_CPL_PROD, "CPL_PROD", REG_RO, 32'h0001_0000, 32'h0);
  reg_add(DNB_REG_CPL_CONS, "CPL_CONS", REG_RW, 32'h0, 32'h0000_03ff);
  reg_add(DNB_REG_RING_STATUS, "RING_STATUS", REG_RO, 32'h0, 32'h0);
  reg_add(DNB_REG_RING_CTRL, "RING_CTRL", REG_WO, 32'h0, 32'h0);
  reg_add(DNB_REG_RING_ERR_INFO, "RING_ERR_INFO", REG_RO, 32'h0, 32'h0);
  reg_add(DNB_REG_RING_ERR_ADDR_LO, "RING_ERR_ADDR_LO", REG_RO, 32'h0, 32'h0);
  reg_add(DNB_REG_RING_ERR_ADDR_HI, "RING_ERR_ADDR_HI", REG_RO, 32'h0, 32'h0);

  // Hit counters and error queue
  reg_add(DNB_REG_CNT_CMD, "CNT_CMD", REG_WO, 32'h0, 32'h0);
  reg_add(DNB_REG_CNT_PKT_LO, "CNT_PKT_LO", REG_RO, 32'h0, 32'h0);
  reg_add(DNB_REG_CNT_PKT_HI, "CNT_PKT_HI", REG_RO, 32'h0, 32'h0);
  reg_add(DNB_REG_CNT_BYTE_LO, "CNT_BYTE_LO", REG_RO, 32'h0, 32'h0);
  reg_add(DNB_REG_CNT_BYTE_HI, "CNT_BYTE_HI", REG_RO, 32'h0, 32'h0);
  reg_add(DNB_REG_CNT_STATUS, "CNT_STATUS", REG_RO, 32'h0, 32'h0);
  reg_add(DNB_REG_ERRQ_STATUS, "ERRQ_STATUS", REG_RO, 32'h0, 32'h0);
  reg_add(DNB_REG_ERRQ_DATA0, "ERRQ_DATA0", REG_RO, 32'h0, 32'h0);
  reg_add(DNB_REG_ERRQ_DATA1, "ERRQ_DATA1", REG_RO, 32'h0, 32'h0);
  reg_add(DNB_REG_ERRQ_POP, "ERRQ_POP", REG_WO, 32'h0, 32'h0);
  reg_expect.delete();
  foreach (reg_map[i]) reg_expect[reg_map[i].offset] = reg_map[i].reset;
endfunction

function automatic int reg_index(bit [11:0] offset);
  foreach (reg_map[i]) if (reg_map[i].offset == offset) return i;
  return -1;
endfunction

// =============================================================================
// Checked accesses
// =============================================================================
task automatic reg_expect_read(bit [11:0] addr, bit [31:0] expected, bit expect_error, string what);
  bit [31:0] data;
  bit slverr;
  apb.read(addr, data, slverr);
  reg_checks++;
  check(slverr == expect_error && data == expected, $sformatf(
        "%s: read 0x%03h gave 0x%08h pslverr %0b, expected 0x%08h pslverr %0b",
        what,
        addr,
        data,
        slverr,
        expected,
        expect_error
        ));
endtask

task automatic reg_expect_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, bit expect_error,
                                string what);
  bit [31:0] unused;
  bit slverr;
  apb.transfer(1'b1, addr, data, strb, unused, slverr);
  reg_checks++;
  check(slverr == expect_error, $sformatf(
        "%s: write 0x%03h <= 0x%08h strobe %b gave pslverr %0b, expected %0b",
        what,
        addr,
        data,
        strb,
        slverr,
        expect_error
        ));
endtask

// Every readable register against its expected value
task automatic reg_check_all(string what);
  foreach (reg_map[i]) begin
    bit [31:0] expected;
    expected = reg_map[i].access == REG_WO ? 32'h0 : reg_expect[reg_map[i].offset];
    reg_expect_read(reg_map[i].offset, expected, 1'b0, {what, " ", reg_map[i].name});
  end
endtask

function automatic bit [31:0] strobe_merge(bit [31:0] old_value, bit [31:0] data, bit [3:0] strb,
                                           bit [31:0] writable);
  bit [31:0] value;
  value = old_value;
  for (int b = 0; b < 4; b++) if (strb[b]) value[8*b+:8] = data[8*b+:8];
  return (value & writable) | (old_value & ~writable);
endfunction

// irq sampled just after the next rising edge
task automatic expect_irq(bit expected, string what);
  @(posedge clk);
  #1;
  reg_checks++;
  check(rif.irq === expected, $sformatf("%s: irq %b, expected %b", what, rif.irq, expected));
endtask

// Entry command on one row with the given operation
function automatic bit [31:0] entry_cmd_word(int row, bit [1:0] op);
  bit [31:0] cmd;
  cmd = '0;
  cmd[DNB_ECMD_ROW+:10] = 10'(row);
  cmd[DNB_ECMD_OP+:2] = op;
  return cmd;
endfunction

// =============================================================================
// regs
// =============================================================================
task automatic test_regs();
  bit [31:0] data;
  bit slverr;
  int unmapped;

  reg_build_map();

  // Reset values
  reg_check_all("reset value");

  // Unmapped offsets, with the two address bits that are ignored
  unmapped = 0;
  for (int offset = 0; offset < 4096; offset += 4) begin
    if (reg_index(12'(offset)) >= 0) continue;
    unmapped++;
    reg_expect_read(12'(offset) | 12'($urandom_range(3)), 32'h0, 1'b1, "unmapped read");
    reg_expect_write(12'(offset), $urandom, 4'($urandom), 1'b1, "unmapped write");
  end
  reg_expect_read(DNB_REG_FAILSAFE | 12'h3, DNB_FAILSAFE_RESET, 1'b0, "paddr[1:0] ignored");
  reg_check_all("after unmapped accesses");

  // Read/write registers with byte strobes
  foreach (reg_map[i]) begin
    bit [31:0] value;
    bit [ 3:0] strb;
    if (reg_map[i].access != REG_RW) continue;
    if (reg_map[i].offset == DNB_REG_CTRL || reg_map[i].offset == DNB_REG_BANK_BIND) continue;
    if (regs_ring_checked(reg_map[i].offset)) continue;
    for (int n = 0; n < 6; n++) begin
      value = $urandom;
      strb  = n == 0 ? 4'hf : n == 1 ? 4'h0 : 4'($urandom);
      reg_expect_write(reg_map[i].offset, value, strb, 1'b0, reg_map[i].name);
      reg_expect[reg_map[i].offset] =
          strobe_merge(reg_expect[reg_map[i].offset], value, strb, reg_map[i].writable);
      reg_expect_read(reg_map[i].offset, reg_expect[reg_map[i].offset], 1'b0, {
                      reg_map[i].name, " after strobed write"});
    end
  end
  writer.staged_known = 1'b0;
  cfg_profile_en = reg_expect[DNB_REG_PROFILE_EN][2:0];
  cfg_failsafe = reg_expect[DNB_REG_FAILSAFE][5:0];
  dnb_model_config(cfg_profile_en, cfg_bank_bind, cfg_failsafe);
  for (int p = 0; p < 3; p++) dnb_model_miss_action(p, reg_expect[DNB_REG_MISS_ACTION0+12'(4*p)]);
  reg_check_all("after strobed writes");

  // Read-only registers refuse writes
  foreach (reg_map[i]) begin
    if (reg_map[i].access != REG_RO) continue;
    reg_expect_write(reg_map[i].offset, ~reg_expect[reg_map[i].offset], 4'hf, 1'b1, {
                     reg_map[i].name, " is read-only"});
  end
  reg_check_all("after writes to read-only registers");

  regs_int_status();
  regs_ring_values();
  regs_pause_refusals();
  regs_bank_bind();
  regs_int_collision();

  // The row forced to poison above is the array scrubber's to find and
  // repair, at a time and with records that this test does not predict
  regs_errq_drain("after the poisoned row");
  reg_expect_write(DNB_REG_INT_STATUS, 32'h3ff, 4'hf, 1'b0, "INT_STATUS clear");
  reg_check_all("at the end");
  $display("regs: %0d register checks, %0d unmapped offsets", reg_checks, unmapped);
endtask

// =============================================================================
// INT_STATUS, INT_ENABLE and irq
// =============================================================================
task automatic regs_int_status();
  bit [10:0] addr;
  bit [38:0] word;

  bit [31:0] data;
  bit slverr;

  // irq follows INT_ENABLE on the edge that completes the write
  reg_expect_write(DNB_REG_INT_ENABLE, 32'h0, 4'hf, 1'b0, "INT_ENABLE clear");
  reg_expect[DNB_REG_INT_ENABLE] = 32'h0;
  expect_irq(1'b0, "irq with INT_ENABLE clear");
  fork
    apb.transfer(1'b1, DNB_REG_INT_ENABLE, 32'h1, 4'hf, data, slverr);
    begin
      @(posedge clk);
      #1;
      check(rif.irq === 1'b0, "irq low before the INT_ENABLE write completes");
      @(posedge clk);
      #1;
      check(rif.irq === 1'b1, "irq high right after the INT_ENABLE write");
    end
  join
  check(!slverr, "INT_ENABLE write accepted");
  reg_expect[DNB_REG_INT_ENABLE] = 32'h1;
  expect_irq(1'b1, "irq with INIT_DONE enabled");

  // Zeros and other bits do not clear
  reg_expect_write(DNB_REG_INT_STATUS, 32'hffff_fc00, 4'hf, 1'b0, "INT_STATUS write of zeros");
  reg_expect_read(DNB_REG_INT_STATUS, 32'h1, 1'b0, "INT_STATUS after writing zeros");
  reg_expect_write(DNB_REG_INT_STATUS, 32'h1, 4'hf, 1'b0, "INT_STATUS clear");
  reg_expect[DNB_REG_INT_STATUS] = 32'h0;
  reg_expect_read(DNB_REG_INT_STATUS, 32'h0, 1'b0, "INT_STATUS after clear");
  expect_irq(1'b0, "irq after clear");

  // A corrected and an uncorrectable action read
  addr = 11'h123;
  writer.write_action(addr, 32'hc0de_5a5a);
  word = dut.u_as.u_ram.mem[addr];
  dut.u_as.u_ram.mem[addr][7] = ~dut.u_as.u_ram.mem[addr][7];
  reg_expect_write(DNB_REG_ACTION_CMD, {21'h0, addr}, 4'hf, 1'b0, "ACTION_CMD read");
  reg_expect_read(DNB_REG_ACTION_DATA, 32'hc0de_5a5a, 1'b0, "corrected action word");
  reg_expect_read(DNB_REG_ACTION_STATUS, 32'h1, 1'b0, "ACTION_STATUS corrected");
  reg_expect_read(DNB_REG_INT_STATUS, 32'h1 << DNB_INT_ACT_CORRECTED, 1'b0,
                  "INT_STATUS.ACT_CORRECTED");
  expect_irq(1'b0, "irq with ACT_CORRECTED not enabled");
  reg_expect_write(DNB_REG_INT_ENABLE, 32'h1 << DNB_INT_ACT_CORRECTED, 4'hf, 1'b0, "INT_ENABLE");
  expect_irq(1'b1, "irq with ACT_CORRECTED enabled");
  reg_expect_write(DNB_REG_INT_ENABLE, 32'h1 << DNB_INT_ACT_UNCORRECTABLE, 4'h1, 1'b0,
                   "INT_ENABLE");
  expect_irq(1'b0, "irq with another cause enabled");

  word[3] = ~word[3];
  word[20] = ~word[20];
  dut.u_as.u_ram.mem[addr] = word;
  reg_expect_write(DNB_REG_ACTION_CMD, {21'h0, addr}, 4'hf, 1'b0, "ACTION_CMD read");
  reg_expect_read(DNB_REG_ACTION_STATUS, 32'h2, 1'b0, "ACTION_STATUS uncorrectable");
  // The uncorrectable record sets ERR_UNCORRECTABLE as it enters its
  // holding register, a few cycles after the read
  repeat (8) @(posedge clk);
  reg_expect_read(DNB_REG_INT_STATUS,
                  (32'h1 << DNB_INT_ACT_CORRECTED) | (32'h1 << DNB_INT_ACT_UNCORRECTABLE) |
                  (32'h1 << DNB_INT_ERR_UNCORRECTABLE), 1'b0, "INT_STATUS.ACT_UNCORRECTABLE");
  expect_irq(1'b1, "irq with ACT_UNCORRECTABLE enabled");
  reg_expect_write(DNB_REG_INT_STATUS, 32'h1 << DNB_INT_ACT_UNCORRECTABLE, 4'h1, 1'b0,
                   "INT_STATUS clear");
  expect_irq(1'b0, "irq after clearing ACT_UNCORRECTABLE");
  reg_expect_write(DNB_REG_INT_STATUS, 32'h3ff, 4'hf, 1'b0, "INT_STATUS clear all");
  reg_expect_write(DNB_REG_INT_ENABLE, 32'h0, 4'hf, 1'b0, "INT_ENABLE");
  reg_expect[DNB_REG_INT_ENABLE] = 32'h0;
  reg_expect[DNB_REG_ACTION_DATA] = 32'hc0de_5a5a;
  reg_expect[DNB_REG_ACTION_STATUS] = 32'h2;
  reg_expect_read(DNB_REG_INT_STATUS, 32'h0, 1'b0, "INT_STATUS cleared");

  // One corrected and one uncorrectable ACTION record at the word, whether
  // the direct read or the background scrub found the error first
  regs_errq_expect(DNB_ES_ACTION, DNB_EK_CORRECTED, 16'(addr), "corrected action word");
  regs_errq_expect(DNB_ES_ACTION, DNB_EK_UNCORRECTABLE, 16'(addr), "uncorrectable action word");
  reg_expect_read(DNB_REG_ERRQ_STATUS, 32'h0, 1'b0, "error queue empty after two pops");

  // Rewrite the word so that no later lookup meets the upset
  writer.write_action(addr, 32'hc0de_5a5a);
  reg_expect_write(DNB_REG_ACTION_CMD, {21'h0, addr}, 4'hf, 1'b0, "ACTION_CMD read");
  reg_expect[DNB_REG_ACTION_STATUS] = 32'h0;
endtask

// =============================================================================
// Ring registers
// =============================================================================
// Sizes and indices are checked against their values, so the random strobed
// writes leave them out and they are written here.
function automatic bit regs_ring_checked(bit [11:0] offset);
  return offset == DNB_REG_CMD_SIZE || offset == DNB_REG_CPL_SIZE ||
      offset == DNB_REG_CMD_PROD || offset == DNB_REG_CPL_CONS;
endfunction

task automatic regs_ring_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, bit refused,
                               string what);
  reg_expect_write(addr, data, strb, refused, what);
  if (!refused) begin
    reg_expect[addr] = strobe_merge(reg_expect[addr], data, strb, reg_map[reg_index(addr)].writable);
    if (addr == DNB_REG_CMD_BASE_LO || addr == DNB_REG_CMD_BASE_HI || addr == DNB_REG_CMD_SIZE) begin
      reg_expect[DNB_REG_CMD_PROD] = 32'h0;
      reg_expect[DNB_REG_CMD_CONS] = 32'h0;
    end
    if (addr == DNB_REG_CPL_BASE_LO || addr == DNB_REG_CPL_BASE_HI || addr == DNB_REG_CPL_SIZE) begin
      reg_expect[DNB_REG_CPL_PROD] = 32'h1 << DNB_CPL_PROD_PHASE;
      reg_expect[DNB_REG_CPL_CONS] = 32'h0;
    end
  end
  reg_expect_read(addr, reg_expect[addr], 1'b0, {what, ", read back"});
endtask

task automatic regs_ring_values();
  // Sizes other than 0 and 2 to 1,024 are refused
  regs_ring_write(DNB_REG_CMD_SIZE, 32'd1, 4'hf, 1'b1, "CMD_SIZE 1");
  regs_ring_write(DNB_REG_CMD_SIZE, 32'd1025, 4'hf, 1'b1, "CMD_SIZE 1025");
  regs_ring_write(DNB_REG_CMD_SIZE, 32'h0000_0402, 4'hf, 1'b1, "CMD_SIZE 1026");
  regs_ring_write(DNB_REG_CMD_SIZE, 32'd1024, 4'hf, 1'b0, "CMD_SIZE 1024");
  regs_ring_write(DNB_REG_CMD_SIZE, 32'd2, 4'hf, 1'b0, "CMD_SIZE 2");
  regs_ring_write(DNB_REG_CPL_SIZE, 32'd1, 4'hf, 1'b1, "CPL_SIZE 1");
  regs_ring_write(DNB_REG_CPL_SIZE, 32'd1500, 4'hf, 1'b1, "CPL_SIZE 1500");
  regs_ring_write(DNB_REG_CPL_SIZE, 32'h0000_0400, 4'h2, 1'b0, "CPL_SIZE 1024 by byte 1");
  regs_ring_write(DNB_REG_CPL_SIZE, 32'h0000_0803, 4'hf, 1'b0, "CPL_SIZE 3, bit 11 ignored");
  regs_ring_write(DNB_REG_CPL_SIZE, 32'd7, 4'hf, 1'b0, "CPL_SIZE 7");

  // Index writes at and above the size are refused
  regs_ring_write(DNB_REG_CMD_PROD, 32'd2, 4'hf, 1'b1, "CMD_PROD equal to the size");
  regs_ring_write(DNB_REG_CPL_CONS, 32'd7, 4'hf, 1'b1, "CPL_CONS equal to the size");
  regs_ring_write(DNB_REG_CPL_CONS, 32'd6, 4'hf, 1'b0, "CPL_CONS 6");
  regs_ring_write(DNB_REG_CPL_CONS, 32'h0000_0103, 4'h1, 1'b0, "CPL_CONS 3 by byte 0");

  // Base and size writes reset the indices
  regs_ring_write(DNB_REG_CPL_BASE_HI, 32'h0000_0012, 4'hf, 1'b0, "CPL_BASE_HI");
  regs_ring_write(DNB_REG_CMD_BASE_LO, 32'hffff_ffff, 4'hf, 1'b0, "CMD_BASE_LO");

  // RESTART while not halted does nothing
  reg_expect_write(DNB_REG_RING_CTRL, 32'h1, 4'hf, 1'b0, "RING_CTRL.RESTART while not halted");

  // Both rings off again, so that no fetch follows the pause release
  regs_ring_write(DNB_REG_CMD_SIZE, 32'd0, 4'hf, 1'b0, "CMD_SIZE 0");
  regs_ring_write(DNB_REG_CPL_SIZE, 32'd0, 4'hf, 1'b0, "CPL_SIZE 0");
  regs_ring_write(DNB_REG_CMD_PROD, 32'd0, 4'hf, 1'b1, "CMD_PROD 0 of a ring that is off");
  reg_check_all("after the ring writes");
endtask

// =============================================================================
// Error queue
// =============================================================================
// The oldest record against its source, kind and location, then popped
task automatic regs_errq_expect(bit [3:0] source, bit [1:0] kind, bit [15:0] location,
                                string what);
  bit [31:0] data;
  bit [31:0] expected;
  expected = '0;
  expected[DNB_EQREC_SOURCE+:4]    = source;
  expected[DNB_EQREC_KIND+:2]      = kind;
  expected[DNB_EQREC_VALID]        = 1'b1;
  expected[DNB_EQREC_LOCATION+:16] = location;
  apb.read_ok(DNB_REG_ERRQ_DATA0, data);
  reg_checks++;
  check(data == expected, $sformatf("%s: ERRQ_DATA0 0x%08h, expected 0x%08h", what, data,
                                    expected));
  reg_expect_write(DNB_REG_ERRQ_POP, 32'h1 << DNB_EQPOP_POP, 4'hf, 1'b0, {what, ", pop"});
endtask

// Records left by other events of the test are popped, counted and shown
task automatic regs_errq_drain(string what);
  bit [31:0] status;
  bit [31:0] data;
  int popped;
  popped = 0;
  apb.read_ok(DNB_REG_ERRQ_STATUS, status);
  while (status[DNB_EQSTAT_COUNT+:6] != 0 && popped < 64) begin
    apb.read_ok(DNB_REG_ERRQ_DATA0, data);
    $display("regs: %s: error record 0x%08h popped", what, data);
    apb.write_ok(DNB_REG_ERRQ_POP, 32'h1 << DNB_EQPOP_POP);
    popped++;
    apb.read_ok(DNB_REG_ERRQ_STATUS, status);
  end
endtask

// =============================================================================
// Commands and BANK_BIND refused while not paused
// =============================================================================
task automatic regs_pause_refusals();
  reg_expect_write(DNB_REG_CTRL, 32'h0, 4'h0, 1'b0, "CTRL without strobe");
  reg_expect_read(DNB_REG_STATUS, 32'h3, 1'b0, "still paused");
  reg_expect_write(DNB_REG_CTRL, 32'h0, 4'h1, 1'b0, "CTRL.PAUSE clear");
  reg_expect[DNB_REG_CTRL]   = 32'h0;
  reg_expect[DNB_REG_STATUS] = 32'h1;
  reg_expect_read(DNB_REG_STATUS, 32'h1, 1'b0, "STATUS.PAUSED follows CTRL.PAUSE");

  reg_expect_write(DNB_REG_BANK_BIND, 32'h0000_0005, 4'hf, 1'b1, "BANK_BIND while not paused");
  reg_expect_write(DNB_REG_BANK_BIND, reg_expect[DNB_REG_BANK_BIND], 4'hf, 1'b1,
                   "unchanged BANK_BIND while not paused");
  reg_expect_write(DNB_REG_ENTRY_CMD, entry_cmd_word(5, DNB_ECMD_READ_ROW), 4'hf, 1'b1,
                   "ENTRY_CMD READ_ROW while not paused");
  reg_expect_write(DNB_REG_ENTRY_CMD, entry_cmd_word(5, DNB_ECMD_WRITE), 4'hf, 1'b1,
                   "ENTRY_CMD WRITE while not paused");
  reg_expect_write(DNB_REG_ACTION_CMD, 32'h0001_0005, 4'hf, 1'b1, "ACTION_CMD while not paused");
  reg_expect_write(DNB_REG_CODE_CMD, 32'h0001_0000, 4'hf, 1'b1, "CODE_CMD while not paused");
  reg_expect_write(DNB_REG_PHASE_CTRL, 32'h1, 4'hf, 1'b1, "PHASE_CTRL while not paused");
  reg_expect_write(DNB_REG_CMD_BASE_LO, 32'h0000_1000, 4'hf, 1'b1, "CMD_BASE_LO while not paused");
  reg_expect_write(DNB_REG_CMD_SIZE, 32'd4, 4'hf, 1'b1, "CMD_SIZE while not paused");
  reg_expect_write(DNB_REG_CPL_BASE_HI, 32'h0000_0001, 4'hf, 1'b1, "CPL_BASE_HI while not paused");
  reg_expect_write(DNB_REG_CPL_SIZE, 32'd4, 4'hf, 1'b1, "CPL_SIZE while not paused");
  reg_check_all("after refused commands");

  // The refused WRITE must not have reached the row
  reg_expect_write(DNB_REG_CTRL, 32'h1, 4'hf, 1'b0, "CTRL.PAUSE set");
  reg_expect[DNB_REG_CTRL]   = 32'h1;
  reg_expect[DNB_REG_STATUS] = 32'h3;
  reg_expect_write(DNB_REG_ENTRY_CMD, entry_cmd_word(5, DNB_ECMD_READ_ROW), 4'hf, 1'b0,
                   "ENTRY_CMD READ_ROW");
  for (int w = 0; w < 5; w++) begin
    reg_expect[DNB_REG_ENTRY_VALUE0+12'(4*w)] = 32'h0;
    reg_expect[DNB_REG_ENTRY_MASK0+12'(4*w)]  = 32'h0;
  end
  reg_expect[DNB_REG_ENTRY_META] = 32'h0;
  reg_expect[DNB_REG_ENTRY_STATUS] = 32'h0;
  writer.staged_known = 1'b0;
  reg_check_all("row 5 after the refused WRITE");
endtask

// =============================================================================
// BANK_BIND refusals
// =============================================================================
task automatic regs_bind(bit [15:0] value, bit expect_error, string what);
  reg_expect_write(DNB_REG_BANK_BIND, {16'h0, value}, 4'hf, expect_error, what);
  if (!expect_error) reg_expect[DNB_REG_BANK_BIND] = {16'h0, value};
  reg_expect_read(DNB_REG_BANK_BIND, reg_expect[DNB_REG_BANK_BIND], 1'b0, {what, ", read back"});
endtask

task automatic regs_row_state(int row, bit [1:0] state);
  writer.write_row(row / DNB_ROWS, row % DNB_ROWS, {5{$urandom}}, '0, dnb_entry_writer::meta_word(
                   16'h0, 10'h3ff, 1'b0, 1'b0, state));
endtask

task automatic regs_bank_bind();
  // Binding codes: 0 none, 1 IPv4, 2 IPv6, 3 egress
  regs_bind(16'h0055, 1'b0, "banks 0 to 3 IPv4");
  regs_bind(16'h0255, 1'b1, "bank 4 IPv6 without bank 5");
  regs_bind(16'h0855, 1'b1, "bank 5 IPv6 without bank 4");
  regs_bind(16'h0655, 1'b1, "bank 4 IPv6 with bank 5 IPv4");
  regs_bind(16'h0a55, 1'b0, "banks 4 and 5 IPv6");
  regs_bind(16'hfa55, 1'b0, "banks 6 and 7 egress");
  regs_bind(16'h0a55, 1'b0, "banks 6 and 7 unbound");

  // A VALID row in bank 2 and a PENDING row in bank 3
  regs_row_state(2 * DNB_ROWS + 17, DNB_SW_VALID);
  regs_row_state(3 * DNB_ROWS + 127, DNB_SW_PENDING);
  regs_bind(16'h0a45, 1'b1, "bank 2 with a VALID row to none");
  regs_bind(16'h0a75, 1'b1, "bank 2 with a VALID row to egress");
  regs_bind(16'h0a15, 1'b1, "bank 3 with a PENDING row to none");
  regs_bind(16'h0a05, 1'b1, "banks 2 and 3 and nothing else");
  regs_bind(16'h0a54, 1'b0, "empty bank 0 to none, busy banks unchanged");
  regs_bind(16'h0a54, 1'b0, "unchanged value with busy banks");
  regs_bind(16'hfa44, 1'b1, "valid change of banks 6 and 7 together with busy bank 2");

  // Freed rows release their banks
  regs_row_state(2 * DNB_ROWS + 17, DNB_SW_FREE);
  regs_bind(16'h0a44, 1'b0, "bank 2 after its row was freed");
  regs_bind(16'h0a04, 1'b1, "bank 3 still holds a PENDING row");
  regs_row_state(3 * DNB_ROWS + 127, DNB_SW_FREE);
  regs_bind(16'h0000, 1'b0, "all banks unbound");

  // Staging now holds the last row written
  for (int w = 0; w < 5; w++) begin
    reg_expect[DNB_REG_ENTRY_VALUE0+12'(4*w)] = writer.staged_value[w];
    reg_expect[DNB_REG_ENTRY_MASK0+12'(4*w)]  = writer.staged_mask[w];
  end
  reg_expect[DNB_REG_ENTRY_META] = writer.staged_meta;
  cfg_bank_bind = 16'h0;
  dnb_model_config(cfg_profile_en, cfg_bank_bind, cfg_failsafe);
endtask

// =============================================================================
// An INT_STATUS event and a clearing write in one cycle
// =============================================================================
// The edge on which a flagged lookup sets ROW_ERROR is measured once from irq,
// then the clearing write is placed one edge before, on, and one edge after
// it. irq follows INT_STATUS in the same cycle (checked in regs_int_status).
task automatic regs_int_collision();
  dnb_stimulus stim;
  dnb_rule_t rules[$];
  dnb_rule_t r;
  dnb_packet_t packets[$];
  int written;
  longint set_offset;
  longint edge_number;
  bit [31:0] data;
  bit slverr;

  stim = new();
  set_profile_en(3'b001);
  set_bank_bind(16'h0001);
  r = rule_any(DNB_PROF_IPV4, 0, 77, 1'b0, 32'h0000_0100);
  r.proto_value = 8'd99;
  r.proto_mask = 8'h00;
  rules.push_back(r);
  writer.place_rules(rules, 8'h01, written);

  // The row is written again with POISON set, so that it stays poisoned
  // with good parity and the array scrubber leaves it
  begin
    dnb_entry_t entries[$];
    rule_entries(rules[0], entries);
    writer.write_row(0, 0, entries[0].value[159:0], entries[0].mask[159:0],
                     dnb_entry_writer::meta_word(entries[0].prio, entries[0].rule_id,
                                                 entries[0].version, 1'b1, DNB_SW_VALID));
  end
  dnb_model_rule_fault(rules[0].handle, FAULT_ROW);

  reg_expect_write(DNB_REG_INT_ENABLE, 32'h1 << DNB_INT_ROW_ERROR, 4'hf, 1'b0, "INT_ENABLE");
  reg_expect_write(DNB_REG_INT_STATUS, 32'h3ff, 4'hf, 1'b0, "INT_STATUS clear");

  reg_expect_read(DNB_REG_INT_STATUS, 32'h0, 1'b0, "INT_STATUS clear before the lookups");

  // Calibration
  packets.push_back(stim.packet_from_rule(rules[0], 1'b0));
  drv.drive(packets, 100, 1, 0);
  set_offset = -1;
  for (int n = 0; n < 2 * DNB_LATENCY + 4; n++) begin
    @(posedge clk);
    edge_number = kif.cycle;
    #1;
    if (rif.irq === 1'b1) begin
      set_offset = edge_number - drv.last_accept;
      break;
    end
  end
  check(set_offset > 0, "a flagged lookup sets INT_STATUS.ROW_ERROR");
  reg_expect_read(DNB_REG_INT_STATUS, 32'h1 << DNB_INT_ROW_ERROR, 1'b0, "ROW_ERROR set");
  if (set_offset <= 0) return;

  for (int delta = -1; delta <= 1; delta++) begin
    longint set_edge;
    longint done_edge;
    reg_expect_write(DNB_REG_INT_STATUS, 32'h1 << DNB_INT_ROW_ERROR, 4'hf, 1'b0, "clear");
    expect_irq(1'b0, "irq low before the collision");
    drv.drive(packets, 100, 1, 0);
    set_edge = drv.last_accept + set_offset;
    while (kif.cycle < set_edge + delta - 2) @(posedge clk);
    apb.transfer(1'b1, DNB_REG_INT_STATUS, 32'h1 << DNB_INT_ROW_ERROR, 4'hf, data, slverr);
    done_edge = kif.cycle;
    check(done_edge == set_edge + delta, $sformatf(
          "clearing write completed on edge %0d, wanted %0d", done_edge, set_edge + delta));
    drain();
    reg_expect_read(DNB_REG_INT_STATUS, delta <= 0 ? 32'h1 << DNB_INT_ROW_ERROR : 32'h0, 1'b0,
                    $sformatf("ROW_ERROR with the clear %0d edges after the event", delta));
  end

  reg_expect_write(DNB_REG_INT_STATUS, 32'h3ff, 4'hf, 1'b0, "INT_STATUS clear");
  reg_expect_write(DNB_REG_INT_ENABLE, 32'h0, 4'hf, 1'b0, "INT_ENABLE");
  reg_expect[DNB_REG_PROFILE_EN]  = {29'h0, cfg_profile_en};
  reg_expect[DNB_REG_BANK_BIND]   = {16'h0, cfg_bank_bind};
  reg_expect[DNB_REG_ACTION_DATA] = r.action;
  for (int w = 0; w < 5; w++) begin
    reg_expect[DNB_REG_ENTRY_VALUE0+12'(4*w)] = writer.staged_value[w];
    reg_expect[DNB_REG_ENTRY_MASK0+12'(4*w)]  = writer.staged_mask[w];
  end
  reg_expect[DNB_REG_ENTRY_META] = writer.staged_meta;
endtask
