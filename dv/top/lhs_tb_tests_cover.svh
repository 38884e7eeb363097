// =============================================================================
// lhs_tb_tests_cover.svh
// Top-level tests for coverage holes
// =============================================================================

class lhs_test_cover extends lhs_test_feature;

  function new(lhs_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    case (name)
      "cover_write_decerr": begin
        setup();
        run_write_decerr();
      end
      "cover_por_alone": begin
        setup();
        run_por_alone();
      end
      "cover_pause_points": begin
        env.level_budget[0] = 0;
        setup();
        run_pause_points();
      end
      default: tb_error($sformatf("no cover test %s", name));
    endcase
  endtask

  // ===========================================================================
  // Record write with DECERR
  // ===========================================================================

  // MEM-22: the record in the failed write is checked and counted as lost,
  // the records after it are unaffected
  task run_write_decerr();
    logic [31:0] v;
    env.axi.add_error(env.ring_base + 32'(RECORD_BYTES), env.ring_base + 32'(2 * RECORD_BYTES) - 1,
                      AXI_RESP_DECERR, 1'b0, 1'b1);
    for (int i = 0; i < 3; i++) begin
      env.launch(session(7 + i, tb_range(2, 10), tb_range(2, 6)));
      env.wait_records(1000000);
    end
    tb_check(env.sb.lost.size() == 1, $sformatf("MEM-22: %0d lost records, expected 1", env.sb.lost.size()));
    env.apb.rd(lhs_env::R_IRQ_STATUS, v);
    tb_check(v[lhs_env::IRQ_RECORD_LOST] === 1'b1, "MEM-22: RECORD_LOST not set");
  endtask

  // ===========================================================================
  // Power-on reset alone
  // ===========================================================================

  // PAR-9: the partition's power-on reset alone, with the engine out of
  // reset, in mid-shift. The sequencer goes idle at once, the session ends
  // with INVALID_STATE, and the partition is held once the reset has ended.
  task run_por_alone();
    lhs_session  victim = plain_session(5, 40, 40, 8, CAPTURE_FULL);
    int unsigned start;
    env.sb.check_loads = 1'b0;
    start = env.parts[5].shifts[0];
    env.launch(victim);
    victim.exp_status = STATUS_INVALID_STATE;
    while (env.parts[5].shifts[0] < start + 20) begin
      @(posedge env.sys.clk_i);
    end

    @(posedge env.sys.part_clk_i[5]);
    #(50);
    env.sys.part_por_n[5] = 1'b0;
    repeat (30) @(posedge env.sys.part_clk_i[5]);
    tb_check(env.parts[5].vif.clamp === 1'b0 && env.parts[5].vif.quiesce_req === 1'b0
             && env.parts[5].vif.part_reset === 1'b0,
             "PAR-9: partition outputs not idle in the power-on reset");
    env.sys.part_por_n[5] <= 1'b1;

    env.wait_records(2000000);
    repeat (200) @(posedge env.sys.clk_i);
    check_held(5, 1'b1);
    env.sw_release(5);
    repeat (2000) @(posedge env.sys.clk_i);
    check_held(5, 1'b0);
    env.sb.check_loads = 1'b1;
    env.launch(plain_session(5, 9, 3, 5, CAPTURE_HALF_FULL));
    env.wait_records(2000000);
  endtask

  // ===========================================================================
  // Pauses in each part of a pattern
  // ===========================================================================

  // Cuts to a budget of zero pause the one session in its first load, in an
  // overlapped load and unload, and in its final unload. Every record must
  // still match the model.
  task run_pause_points();
    localparam int unsigned LEN      = 200;
    localparam int unsigned PATTERNS = 3;
    int unsigned marks[3] = '{LEN / 2, LEN + LEN / 2, PATTERNS * LEN + LEN / 2};

    env.sb.strict_timing = 1'b0;
    foreach (marks[m]) begin
      lhs_session  s = plain_session(6, LEN, PATTERNS, DIV_MAX, CAPTURE_FULL_HALF);
      int unsigned start;
      start = env.parts[6].shifts[0];
      env.launch(s);
      while (env.parts[6].shifts[0] < start + marks[m] && s.t_record == 0) begin
        @(posedge env.sys.clk_i);
      end
      tb_check(s.t_record == 0, $sformatf("session ended before shift %0d", marks[m]));
      env.pwr.request(0);
      repeat (tb_range(500, 1500)) @(posedge env.sys.clk_i);
      env.pwr.request(NUM_LEVELS - 1);
      env.wait_records(2000000);
    end
  endtask

endclass

// Tests of this file by name, or null
function automatic lhs_test_base lhs_cover_test(string name, lhs_env env);
  lhs_test_cover t;
  if (!(name inside {"cover_write_decerr", "cover_por_alone", "cover_pause_points"})) begin
    return lhs_mem_test(name, env);
  end
  t = new(env, name);
  return t;
endfunction
