// =============================================================================
// dnb_tests_cover.svh : directed tests for cover points of the test plan
// =============================================================================

// =============================================================================
// cover_reset_wait
// =============================================================================
// Reset in the second cycle of an ENTRY_CMD write that waits for its slot. In
// the first cycle of the access the command has not yet reached the
// scheduler, so reset_mid, which resets there, leaves the request unseen.
task automatic test_cover_reset_wait();
  dnb_stimulus stim;
  dnb_rule_t rules[$];
  int written;
  int row;
  int waited;

  stim = new();
  shuffle_rule_ids();
  reg_build_map();
  set_profile_en(3'b101);
  set_bank_bind(16'h3055);
  single_entry_rules(stim, DNB_PROF_IPV4, 24, rules);
  writer.place_rules(rules, 8'h0f, written);
  check(written == 24, $sformatf("%0d of 24 entries written", written));
  send_mixed(stim, rules, 200, 3'b101, 100);

  // A command that meets its slot within two cycles is let finish and retried
  row = 2 * DNB_ROWS + 17;
  writer.stage({5{32'h3c3c_c3c3}}, '0,
               dnb_entry_writer::meta_word(16'h2, 10'h1a5, 1'b0, 1'b0, DNB_SW_VALID));
  waited = 0;
  for (int attempt = 0; attempt < 16 && waited < 2; attempt++) begin
    @(posedge clk);
    aif.psel    <= 1'b1;
    aif.penable <= 1'b0;
    aif.pwrite  <= 1'b1;
    aif.paddr   <= DNB_REG_ENTRY_CMD;
    aif.pwdata  <= entry_cmd_word(row, DNB_ECMD_WRITE);
    aif.pstrb   <= 4'hf;
    @(posedge clk);
    aif.penable <= 1'b1;
    waited = 0;
    for (int cycle = 0; cycle < 2; cycle++) begin
      @(posedge clk);
      #2;
      if (aif.pready !== 1'b0) break;
      waited++;
    end
    if (waited < 2) apb.idle();
  end
  check(waited == 2, "ENTRY_CMD still waiting for its slot in its second access cycle");
  reset_quiet(4, "reset during the second cycle of a waiting ENTRY_CMD");
  reset_after(stim, rules);
  begin
    row_image_t image;
    image.value = '0;
    image.mask  = '0;
    image.meta  = '0;
    expect_row(row, image, 1'b0, DNB_ST_FREE, "row of the command cut by reset");
  end
endtask
