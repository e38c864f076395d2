// =============================================================================
// dnb_tests_cover.svh : directed tests for cover points of the test plan
// =============================================================================

// =============================================================================
// cover_reset_wait
// =============================================================================
// Reset while an ENTRY_CMD write waits for its slot with its request already
// at the scheduler. reset_mid resets in the first cycle of the access, before
// the command reaches the scheduler, so the request is never seen waiting.
// The request is watched at the top level only to time the reset.
task automatic test_cover_reset_wait();
  dnb_stimulus stim;
  dnb_rule_t rules[$];
  int written;
  int row;
  bit waiting;

  stim = new();
  shuffle_rule_ids();
  reg_build_map();
  set_profile_en(3'b101);
  set_bank_bind(16'h3055);
  single_entry_rules(stim, DNB_PROF_IPV4, 24, rules);
  writer.place_rules(rules, 8'h0f, written);
  check(written == 24, $sformatf("%0d of 24 entries written", written));
  send_mixed(stim, rules, 200, 3'b101, 100);

  // A command that meets its slot before its request is seen is let finish
  // and retried
  row = 2 * DNB_ROWS + 17;
  writer.stage({5{32'h3c3c_c3c3}}, '0,
               dnb_entry_writer::meta_word(16'h2, 10'h1a5, 1'b0, 1'b0, DNB_SW_VALID));
  waiting = 1'b0;
  for (int attempt = 0; attempt < 16 && !waiting; attempt++) begin
    @(posedge clk);
    aif.psel    <= 1'b1;
    aif.penable <= 1'b0;
    aif.pwrite  <= 1'b1;
    aif.paddr   <= DNB_REG_ENTRY_CMD;
    aif.pwdata  <= entry_cmd_word(row, DNB_ECMD_WRITE);
    aif.pstrb   <= 4'hf;
    @(posedge clk);
    aif.penable <= 1'b1;
    for (int cycle = 0; cycle < 12; cycle++) begin
      @(posedge clk);
      #2;
      if (aif.pready !== 1'b0) break;
      if (dut.hu_ms_req === 1'b1) begin
        waiting = 1'b1;
        break;
      end
    end
    if (!waiting) apb.idle();
  end
  check(waiting, "ENTRY_CMD request at the scheduler while the access waits");

  // The next edge samples the waiting request, and reset is low at the one after
  @(posedge clk);
  #2;
  reset_quiet(4, "reset while an ENTRY_CMD request waits for its slot");
  reset_after(stim, rules);
  begin
    row_image_t image;
    image.value = '0;
    image.mask  = '0;
    image.meta  = '0;
    expect_row(row, image, 1'b0, DNB_ST_FREE, "row of the command cut by reset");
  end
endtask

// =============================================================================
// cover_pair0
// =============================================================================
// IPv6 rules in the pair of banks 0 and 1, which no other test binds to the
// IPv6 profile, beside IPv4 rules in banks 2 to 7.
task automatic test_cover_pair0();
  dnb_stimulus stim;
  dnb_rule_t rules4[$];
  dnb_rule_t rules6[$];
  dnb_rule_t all_rules[$];
  int written;
  int entries;
  int keys;

  stim = new();
  keys = plusarg_int("KEYS", 2000);
  shuffle_rule_ids();
  random_result_words();
  set_bank_bind(16'h555A);
  check(banks_of(DNB_PROF_IPV6) == 8'h03, "IPv6 profile on banks 0 and 1 only");

  random_rules(stim, DNB_PROF_IPV6, 40, 100, 31, 8, rules6);
  random_rules(stim, DNB_PROF_IPV4, 80, 500, 31, 30, rules4);
  check(rules6.size() > 0 && rules4.size() > 0, "rules drawn for both profiles");
  entries = 0;
  foreach (rules6[i]) entries += rule_expansion(rules6[i]);
  writer.place_rules(rules6, banks_of(DNB_PROF_IPV6), written);
  check(written == entries, $sformatf("%0d of %0d IPv6 entries written", written, entries));
  entries = 0;
  foreach (rules4[i]) entries += rule_expansion(rules4[i]);
  writer.place_rules(rules4, banks_of(DNB_PROF_IPV4), written);
  check(written == entries, $sformatf("%0d of %0d IPv4 entries written", written, entries));
  $display("cover_pair0: %0d IPv6 and %0d IPv4 rules", rules6.size(), rules4.size());
  set_profile_en(3'b011);

  foreach (rules6[i]) all_rules.push_back(rules6[i]);
  foreach (rules4[i]) all_rules.push_back(rules4[i]);
  send_mixed(stim, all_rules, keys, 3'b011);
  check(sb.keys == keys, $sformatf("%0d keys accepted, %0d sent", sb.keys, keys));
  check(sb.hits > keys / 4, $sformatf("enough hits (%0d)", sb.hits));
  check(sb.profile_hits[DNB_PROF_IPV6] > 0,
        $sformatf("%0d IPv6 hits in banks 0 and 1", sb.profile_hits[DNB_PROF_IPV6]));
  $display("cover_pair0: %0d IPv6 hits", sb.profile_hits[DNB_PROF_IPV6]);
endtask
