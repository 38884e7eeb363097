// =============================================================================
// tb_mbist_model.sv
// Self-test of the memory fault model and reference model
// =============================================================================

`timescale 1ns / 1ps

`include "lhs_tb_clock.svh"

module tb_mbist_model;

  import lhs_pkg::*;
  import lhs_tb_log_pkg::*;
  import lhs_mbist_tb_pkg::*;

  // ===========================================================================
  // Clock and collar
  // ===========================================================================

  logic    clk;
  realtime half = 0.833;

  `LHS_TB_CLOCK(clk, half)

  lhs_tb_mem_if mem_if (.clk_i(clk));

  lhs_mem_collar collar;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic lhs_mem_desc march_desc(int unsigned addr_bits, int unsigned width,
                                             int unsigned col_mux_log2, int unsigned spare_rows,
                                             int unsigned spare_ios, bit repair,
                                             lhs_repair_t prior = '0);
    lhs_mem_desc desc = new();
    desc.march_c_minus();
    desc.count       = 1;
    desc.repair      = repair;
    desc.order       = 1'b0;
    desc.backgrounds = 4'b0001;
    desc.entry[0].set(0, addr_bits, width, col_mux_log2, spare_rows, spare_ios, 1, prior);
    return desc;
  endfunction

  // Unwritten words read 0, so that the hand-worked cases hold
  function automatic lhs_mem_model hand_model(int unsigned id, int unsigned addr_bits,
                                              int unsigned width, int unsigned col_mux_log2,
                                              int unsigned spare_rows, int unsigned spare_ios,
                                              int unsigned latency, logic [63:0] seed);
    lhs_mem_model model = new(id, addr_bits, width, col_mux_log2, spare_rows, spare_ios,
                              latency, seed);
    model.init_random = 1'b0;
    return model;
  endfunction

  function automatic lhs_mbist_ref run_model(lhs_mem_desc desc, lhs_mem_model model);
    lhs_mbist_ref reference = new(desc);
    reference.add_memory(model);
    reference.run();
    return reference;
  endfunction

  function automatic lhs_repair_t row_word(int unsigned spare, int unsigned row);
    lhs_repair_t word = '0;
    word.row[spare].valid = 1'b1;
    word.row[spare].row   = MEM_ADDR_W'(row);
    return word;
  endfunction

  function automatic lhs_repair_t io_word(int unsigned spare, int unsigned bit_index);
    lhs_repair_t word = '0;
    word.io[spare].valid     = 1'b1;
    word.io[spare].bit_index = MEM_BIT_W'(bit_index);
    return word;
  endfunction

  // Record fields against a hand-worked expectation
  function automatic void expect_record(string label, lhs_mbist_ref reference,
                                        mem_outcome_e outcome, int unsigned fail_count,
                                        int unsigned addr, int unsigned element,
                                        int unsigned op, logic [63:0] bits,
                                        int unsigned reruns, logic [3:0] bad,
                                        lhs_repair_t repair, int unsigned loads);
    lhs_mem_record_t record = reference.result[0].record;
    tb_check(record.outcome == outcome, $sformatf("%s: outcome %s, expected %s", label,
                                                  record.outcome.name(), outcome.name()));
    tb_check(record.fail_count == fail_count, $sformatf("%s: fail count %0d, expected %0d", label,
                                                        record.fail_count, fail_count));
    tb_check(record.fail_addr == addr && record.fail_element == element && record.fail_op == op
             && record.fail_bits == bits,
             $sformatf("%s: first fail %0h e%0d o%0d bits %0h, expected %0h e%0d o%0d bits %0h",
                       label, record.fail_addr, record.fail_element, record.fail_op,
                       record.fail_bits, addr, element, op, bits));
    tb_check(record.reruns == reruns && record.bad_spares == bad,
             $sformatf("%s: reruns %0d bad %04b, expected %0d and %04b", label, record.reruns,
                       record.bad_spares, reruns, bad));
    tb_check(record.repair == repair, $sformatf("%s: repair %012h, expected %012h", label,
                                                record.repair, repair));
    tb_check(reference.result[0].loads.size() == loads,
             $sformatf("%s: %0d repair loads, expected %0d", label,
                       reference.result[0].loads.size(), loads));
    tb_info($sformatf("%s: %s", label, reference.describe(0)));
  endfunction

  // ===========================================================================
  // Hand-worked cases
  // ===========================================================================

  // 4 words of 4 bits, March C- on the solid background
  task automatic test_hand();
    lhs_mem_desc  desc;
    lhs_mem_model model;
    lhs_mbist_ref reference;
    lhs_repair_t  prior;

    // Stuck-at-0 at word 2 bit 1: r1 of elements 2 and 4 fail
    desc  = march_desc(2, 4, 0, 1, 0, 1'b1);
    model = hand_model(0, 2, 4, 0, 1, 0, 1, 64'h11);
    model.add_fault(lhs_mem_fault::stuck_at(2, 1, 1'b0));
    reference = run_model(desc, model);
    expect_record("SA0 row spare", reference, MEM_REPAIRED, 2, 2, 2, 0, 64'h2, 0, 4'b0000,
                  row_word(0, 2), 2);
    tb_check(reference.result[0].messages.size() == 1
             && reference.result[0].messages[0].word == row_word(0, 2)
             && reference.result[0].messages[0].index == 0, "SA0 row spare: REPAIR message");
    tb_check(reference.result[0].ops == 2 * 10 * 4, "SA0 row spare: two passes of 40 operations");

    // The same with one spare IO, with no spare and with repair off
    desc  = march_desc(2, 4, 0, 0, 1, 1'b1);
    model = hand_model(0, 2, 4, 0, 0, 1, 1, 64'h11);
    model.add_fault(lhs_mem_fault::stuck_at(2, 1, 1'b0));
    reference = run_model(desc, model);
    expect_record("SA0 IO spare", reference, MEM_REPAIRED, 2, 2, 2, 0, 64'h2, 0, 4'b0000,
                  io_word(0, 1), 2);
    desc  = march_desc(2, 4, 0, 0, 0, 1'b1);
    model = hand_model(0, 2, 4, 0, 0, 0, 1, 64'h11);
    model.add_fault(lhs_mem_fault::stuck_at(2, 1, 1'b0));
    reference = run_model(desc, model);
    expect_record("SA0 no spare", reference, MEM_UNREPAIRABLE, 2, 2, 2, 0, 64'h2, 0, 4'b0000,
                  '0, 1);
    tb_check(reference.result[0].messages.size() == 0, "SA0 no spare: no REPAIR message");
    desc  = march_desc(2, 4, 0, 2, 2, 1'b0);
    model = hand_model(0, 2, 4, 0, 2, 2, 1, 64'h11);
    model.add_fault(lhs_mem_fault::stuck_at(2, 1, 1'b0));
    reference = run_model(desc, model);
    expect_record("SA0 repair off", reference, MEM_FAIL, 2, 2, 2, 0, 64'h2, 0, 4'b0000, '0, 1);

    // Stuck-at-1 at word 1 bit 0: r0 of elements 1, 3 and 5 fail
    desc  = march_desc(2, 4, 0, 1, 1, 1'b1);
    model = hand_model(0, 2, 4, 0, 1, 1, 1, 64'h12);
    model.add_fault(lhs_mem_fault::stuck_at(1, 0, 1'b1));
    reference = run_model(desc, model);
    expect_record("SA1", reference, MEM_REPAIRED, 3, 1, 1, 0, 64'h1, 0, 4'b0000,
                  row_word(0, 1), 2);

    // Word 3 bit 2 cannot rise: r1 of elements 2 and 4 fail
    desc  = march_desc(2, 4, 0, 0, 1, 1'b1);
    model = hand_model(0, 2, 4, 0, 0, 1, 1, 64'h13);
    model.add_fault(lhs_mem_fault::transition(3, 2, 1'b1));
    reference = run_model(desc, model);
    expect_record("TF up", reference, MEM_REPAIRED, 2, 3, 2, 0, 64'h4, 0, 4'b0000,
                  io_word(0, 2), 2);

    // Word 3 bit 2 cannot fall: r0 of elements 3 and 5 fail
    desc  = march_desc(2, 4, 0, 0, 1, 1'b1);
    model = hand_model(0, 2, 4, 0, 0, 1, 1, 64'h13);
    model.add_fault(lhs_mem_fault::transition(3, 2, 1'b0));
    reference = run_model(desc, model);
    expect_record("TF down", reference, MEM_REPAIRED, 2, 3, 3, 0, 64'h4, 0, 4'b0000,
                  io_word(0, 2), 2);

    // Rising write of 0.0 inverts 1.0: r0 of element 1 and r1 of element 4 at word 1
    desc  = march_desc(2, 4, 0, 1, 0, 1'b1);
    model = hand_model(0, 2, 4, 0, 1, 0, 1, 64'h14);
    model.add_fault(lhs_mem_fault::coupling_inv(0, 0, 1, 0, 1'b1));
    reference = run_model(desc, model);
    expect_record("CFin", reference, MEM_REPAIRED, 2, 1, 1, 0, 64'h1, 0, 4'b0000,
                  row_word(0, 1), 2);

    // Falling write of 2.3 forces 1.3 to 1: element 2 writes 0 at word 2 after
    // word 1, and the down element 3 reads word 1 first
    desc  = march_desc(2, 4, 0, 1, 0, 1'b1);
    model = hand_model(0, 2, 4, 0, 1, 0, 1, 64'h15);
    model.add_fault(lhs_mem_fault::coupling_idem(2, 3, 1, 3, 1'b0, 1'b1));
    reference = run_model(desc, model);
    expect_record("CFid", reference, MEM_REPAIRED, 1, 1, 3, 0, 64'h8, 0, 4'b0000,
                  row_word(0, 1), 2);

    // Word 1 reaches word 3
    desc  = march_desc(2, 4, 0, 2, 0, 1'b1);
    model = hand_model(0, 2, 4, 0, 2, 0, 1, 64'h16);
    model.add_fault(lhs_mem_fault::decoder_fault(1, DEC_OTHER, 3));
    reference = run_model(desc, model);
    expect_record("AF other", reference, MEM_REPAIRED, 4, 3, 1, 0, 64'hf, 0, 4'b0000,
                  lhs_repair_t'(row_word(0, 3) | row_word(1, 1)), 2);

    // Faulty new spare row: row 2 of an 8-word memory with 2 words per row
    desc  = march_desc(3, 4, 1, 2, 0, 1'b1);
    model = hand_model(0, 3, 4, 1, 2, 0, 1, 64'h17);
    model.add_fault(lhs_mem_fault::stuck_at(4, 1, 1'b0));
    model.add_fault(lhs_mem_fault::spare_row_whole(0, 1'b1));
    reference = run_model(desc, model);
    expect_record("bad new row", reference, MEM_REPAIRED, 2, 4, 2, 0, 64'h2, 1, 4'b0001,
                  row_word(1, 2), 4);
    tb_check(reference.result[0].messages.size() == 2
             && reference.result[0].messages[0].word == row_word(0, 2)
             && reference.result[0].messages[1].word == row_word(1, 2),
             "bad new row: two REPAIR messages");

    // Faulty new spare IO
    desc  = march_desc(2, 4, 0, 0, 2, 1'b1);
    model = hand_model(0, 2, 4, 0, 0, 2, 1, 64'h18);
    model.add_fault(lhs_mem_fault::io_fault(2, 1'b0));
    model.add_fault(lhs_mem_fault::spare_io_whole(0, 1'b1));
    reference = run_model(desc, model);
    expect_record("bad new IO", reference, MEM_REPAIRED, 8, 0, 2, 0, 64'h4, 1, 4'b0100,
                  io_word(1, 2), 4);

    // Faulty spare row of PRIOR
    prior = row_word(0, 1);
    desc  = march_desc(3, 4, 1, 2, 0, 1'b1, prior);
    model = hand_model(0, 3, 4, 1, 2, 0, 1, 64'h19);
    model.add_fault(lhs_mem_fault::spare_row_whole(0, 1'b1));
    reference = run_model(desc, model);
    expect_record("bad prior row", reference, MEM_UNREPAIRABLE, 6, 2, 1, 0, 64'hf, 0, 4'b0000,
                  prior, 1);

    // Faulty prior spare row that the verify pass meets: the first pass fails
    // in row 3 and in the prior row 1, whose spare 0 has one bad cell that
    // only r1 reaches
    prior = row_word(0, 1);
    desc  = march_desc(3, 4, 1, 2, 0, 1'b1, prior);
    model = hand_model(0, 3, 4, 1, 2, 0, 1, 64'h1a);
    model.add_fault(lhs_mem_fault::spare_row_cell(0, 0, 0, 1'b1));
    model.add_fault(lhs_mem_fault::row_fault(3, 1'b0));
    reference = run_model(desc, model);
    tb_check(reference.result[0].record.outcome == MEM_UNREPAIRABLE,
             "prior row fail with a free spare: UNREPAIRABLE");

    // Row-fast addressing and backgrounds
    tb_check(lhs_mbist_ref::address_at(1, 3, 1, 1'b1) == 2
             && lhs_mbist_ref::address_at(4, 3, 1, 1'b1) == 1
             && lhs_mbist_ref::address_at(7, 3, 1, 1'b1) == 7
             && lhs_mbist_ref::address_at(5, 3, 1, 1'b0) == 5, "row-fast address order");
    check_background(BG_CHECKER, 2, 2, 1, '{64'h0, 64'h3, 64'h3, 64'h0});
    check_background(BG_COLUMN, 2, 4, 0, '{64'ha, 64'ha, 64'ha, 64'ha});
    check_background(BG_ROW, 2, 4, 1, '{64'h0, 64'h0, 64'hf, 64'hf});
    check_background(BG_CHECKER, 2, 4, 0, '{64'ha, 64'h5, 64'ha, 64'h5});
  endtask

  // Writes the background with element (w0) and reads it back in (r0)
  task automatic check_background(background_e background, int unsigned addr_bits,
                                  int unsigned width, int unsigned col_mux_log2,
                                  logic [63:0] words[4]);
    lhs_mem_desc  desc;
    lhs_mem_model model;
    lhs_mbist_ref reference;
    desc = march_desc(addr_bits, width, col_mux_log2, 0, 0, 1'b0);
    desc.elements    = 1;
    desc.elem[0]     = lhs_mem_desc::make_elem(1'b0, "w0");
    desc.backgrounds = 4'b0001 << background;
    model            = new(0, addr_bits, width, col_mux_log2, 0, 0, 1, 64'h20);
    reference        = run_model(desc, model);
    foreach (words[a]) begin
      tb_check(reference.mems[0].read(a) == words[a],
               $sformatf("background %s word %0d: %0h, expected %0h", background.name(), a,
                         reference.mems[0].read(a), words[a]));
    end
  endtask

  // ===========================================================================
  // Analysis against the exhaustive search
  // ===========================================================================

  task automatic test_analysis();
    lhs_mem_analysis analysis;
    lhs_mem_fail_map map;
    lhs_repair_t     prior;
    logic [3:0]      bad;
    int unsigned     rows;
    int unsigned     ios;
    int unsigned     fails;
    int unsigned     row;
    logic [63:0]     bits;
    bit              found;
    bit              possible;
    int unsigned     repairable = 0;

    // Hand cases of 11.7
    analysis = new('0, 2, 2, '0);
    tb_check(analysis.order.size() == 6 && analysis.order[0] == "RRII" && analysis.order[1] == "RIRI"
             && analysis.order[2] == "RIIR" && analysis.order[3] == "IRRI"
             && analysis.order[4] == "IRIR" && analysis.order[5] == "IIRR",
             "analyzer orders for two rows and two IOs");
    analysis = new('0, 1, 1, '0);
    analysis.add_fail(5, 64'h1);
    analysis.add_fail(7, 64'h1);
    tb_check(analysis.found() && analysis.word() == io_word(0, 0), "fewest spares wins");
    analysis = new('0, 1, 2, '0);
    analysis.add_fail(3, 64'h6);
    tb_check(analysis.found() && analysis.word() == row_word(0, 3), "lowest numbered wins a tie");
    analysis = new('0, 0, 2, '0);
    analysis.add_fail(3, 64'h7);
    tb_check(!analysis.found() && analysis.word() == '0, "three bits, two IOs: none");
    analysis = new(row_word(0, 9), 2, 0, 4'b0010);
    analysis.add_fail(9, 64'hff);
    analysis.add_fail(4, 64'h1);
    tb_check(!analysis.found(), "bad spare row left out");
    analysis = new(row_word(0, 9), 2, 0, 4'b0000);
    analysis.add_fail(9, 64'hff);
    analysis.add_fail(4, 64'h1);
    tb_check(analysis.found() && analysis.word() == (row_word(0, 9) | row_word(1, 4)),
             "free spare row 1 beside a prior row 0");

    // Random maps: the analysis finds a word exactly when the search does,
    // and the word covers every fail
    repeat (3000) begin
      rows  = tb_range(0, 2);
      ios   = tb_range(0, 2);
      bad   = 4'($urandom);
      prior = '0;
      if (rows > 0 && tb_chance(30)) prior.row[0] = '{valid: 1'b1, row: MEM_ADDR_W'(tb_range(0, 7))};
      if (ios > 1 && tb_chance(30)) prior.io[1] = '{valid: 1'b1, bit_index: MEM_BIT_W'(tb_range(0, 7))};
      analysis = new(prior, rows, ios, bad);
      map      = new();
      fails    = tb_range(1, 6);
      repeat (fails) begin
        row  = tb_range(0, 7);
        bits = '0;
        repeat (tb_range(1, 3)) bits[tb_range(0, 7)] = 1'b1;
        analysis.add_fail(row, bits);
        map.add(row, bits);
      end
      found    = analysis.found();
      possible = lhs_mem_repair_search::can_repair(map, prior, rows, ios, bad);
      tb_check(found == possible, $sformatf("analysis %0d, search %0d (rows %0d ios %0d bad %04b)",
                                            found, possible, rows, ios, bad));
      if (found) begin
        repairable++;
        tb_check(map.covered_by(analysis.word()), "analysis word covers every fail");
      end
    end
    tb_check(repairable > 300 && repairable < 2700, $sformatf("%0d of 3000 maps repairable", repairable));
  endtask

  // ===========================================================================
  // Collar: reference traces driven through the port
  // ===========================================================================

  // Issues the trace of one memory with steps back to back, compares every
  // read at its latency and counts the fails seen at the port
  task automatic drive_trace(lhs_mbist_mem_result result, int unsigned latency,
                             output int unsigned fails, output int unsigned first_fails);
    logic [63:0]  want[$];
    int unsigned  passes = 0;
    int unsigned  pending[$];
    logic [63:0]  mask;
    lhs_mem_model mem = collar.memory(result.id);

    // One assignment per signal and edge (see tb_lhs_mbist)
    mask        = mem.width_mask;
    fails       = 0;
    first_fails = 0;
    foreach (result.trace[i]) begin
      @(posedge clk);
      if (result.trace[i].pass_first) passes++;
      mem_if.mem_we_o    <= result.trace[i].kind == MOP_WRITE;
      mem_if.mem_re_o    <= result.trace[i].kind == MOP_READ;
      mem_if.mem_addr_o  <= (result.trace[i].kind == MOP_REPAIR) ? '0 : result.trace[i].addr;
      mem_if.mem_wdata_o <= (result.trace[i].kind == MOP_WRITE) ? result.trace[i].data : '0;
      mem_if.rep_we_o    <= result.trace[i].kind == MOP_REPAIR;
      mem_if.rep_id_o    <= (result.trace[i].kind == MOP_REPAIR) ? result.trace[i].id : '0;
      mem_if.rep_data_o  <= (result.trace[i].kind == MOP_REPAIR) ? result.trace[i].data[REPAIR_W-1:0] : '0;
      if (result.trace[i].kind == MOP_READ) begin
        want.push_back(result.trace[i].data);
        pending.push_back(latency + 2);
      end
      compare_reads(want, pending, mask, passes, fails, first_fails);

      // No operation in the cycle of a repair write, and the reads before it
      // return first
      if (result.trace[i].kind == MOP_REPAIR) begin
        repeat (latency + 1) begin
          @(posedge clk);
          quiet_port();
          compare_reads(want, pending, mask, passes, fails, first_fails);
        end
      end
    end
    repeat (latency + 2) begin
      @(posedge clk);
      quiet_port();
      compare_reads(want, pending, mask, passes, fails, first_fails);
    end
  endtask

  task automatic quiet_port();
    mem_if.mem_we_o    <= 1'b0;
    mem_if.mem_re_o    <= 1'b0;
    mem_if.mem_addr_o  <= '0;
    mem_if.mem_wdata_o <= '0;
    mem_if.rep_we_o    <= 1'b0;
    mem_if.rep_id_o    <= '0;
    mem_if.rep_data_o  <= '0;
  endtask

  // Counts down each read and compares it at the edge that ends the cycle its
  // data is due in. A read set up at an edge is in the cycle after it.
  function automatic void compare_reads(ref logic [63:0] want[$], ref int unsigned pending[$],
                                        input logic [63:0] mask, input int unsigned passes,
                                        ref int unsigned fails, ref int unsigned first_fails);
    foreach (pending[i]) pending[i]--;
    if (pending.size() != 0 && pending[0] == 0) begin
      if (((mem_if.mem_rdata_i ^ want[0]) & mask) != 0) begin
        fails++;
        if (passes == 1) first_fails++;
      end
      void'(want.pop_front());
      void'(pending.pop_front());
    end
  endfunction

  task automatic test_collar();
    lhs_mem_desc  desc;
    lhs_mem_model models[$];
    lhs_mbist_ref reference;
    int unsigned  fails;
    int unsigned  first_fails;
    int unsigned  checked = 0;

    mem_if.quiesce_req_o = 1'b1;
    mem_if.quiesce_ack_i = 1'b1;
    mem_if.clamp_o       = 1'b1;
    mem_if.part_reset_o  = 1'b0;
    mem_if.mem_en_o      = 1'b1;

    for (int round = 0; round < 12; round++) begin
      desc = new();
      desc.max_count     = 3;
      desc.max_addr_bits = 5;
      if (!desc.randomize()) $fatal(1, "descriptor randomization failed");
      desc.models(models, tb_rand64());
      collar.clear();
      reference = new(desc);
      reference.keep_trace = 1'b1;
      foreach (models[i]) begin
        models[i].random_faults(tb_range(0, 3), 1'b1);
        collar.add_memory(models[i]);
        reference.add_memory(models[i]);
      end
      reference.run();
      foreach (reference.result[i]) begin
        mem_if.mem_id_o <= MEM_IDX_W'(desc.entry[i].id);
        drive_trace(reference.result[i], desc.entry[i].latency, fails, first_fails);
        tb_check(fails == reference.result[i].all_fails,
                 $sformatf("round %0d memory %0d: %0d fails at the port, model %0d", round, i,
                           fails, reference.result[i].all_fails));
        tb_check(first_fails == reference.result[i].record.fail_count,
                 $sformatf("round %0d memory %0d: %0d first-pass fails at the port, model %0d",
                           round, i, first_fails, reference.result[i].record.fail_count));
        tb_check(collar.memory(desc.entry[i].id).repair == reference.result[i].record.repair,
                 "collar repair register ends on the record's word");
        checked++;
      end
    end
    tb_check(collar.errors == 0, "no collar error on a clean port");
    tb_check(checked > 12, "collar traces checked");
    collar_faults();
  endtask

  // Each port rule broken once, with reporting off
  task automatic collar_faults();
    lhs_mem_model model = new(2, 3, 8, 0, 1, 1, 2, 64'h30);
    lhs_mem_model other;
    int unsigned  errors_before;

    collar.clear();
    collar.add_memory(model);
    collar.report = 1'b0;
    mem_if.mem_id_o <= 4'd2;

    expect_collar_error("we and re", '{we: 1, re: 1, addr: 0, data: 0, rep: 0, ready: 1, en: 1});
    expect_collar_error("address out of range", '{we: 1, re: 0, addr: 8, data: 0, rep: 0, ready: 1, en: 1});
    expect_collar_error("data above width", '{we: 1, re: 0, addr: 1, data: 64'h100, rep: 0, ready: 1, en: 1});
    expect_collar_error("not ready", '{we: 0, re: 1, addr: 1, data: 0, rep: 0, ready: 0, en: 1});
    expect_collar_error("enable low", '{we: 0, re: 1, addr: 1, data: 0, rep: 0, ready: 1, en: 0});
    expect_collar_error("repair with operation", '{we: 0, re: 1, addr: 1, data: 0, rep: 1, ready: 1, en: 1});
    expect_collar_error("address without operation", '{we: 0, re: 0, addr: 3, data: 0, rep: 0, ready: 1, en: 1});

    // Repair write torn within its cycle
    errors_before = collar.errors;
    @(posedge clk);
    mem_if.rep_we_o   <= 1'b1;
    mem_if.rep_id_o   <= 4'd2;
    mem_if.rep_data_o <= 48'h1_0001;
    @(negedge clk);
    #0.2 mem_if.rep_we_o = 1'b0;
    mem_if.rep_id_o   = '0;
    mem_if.rep_data_o = '0;
    @(posedge clk);
    @(posedge clk);
    tb_check(collar.errors > errors_before, "torn repair write flagged");

    // Two-cycle repair write
    errors_before = collar.errors;
    @(posedge clk);
    mem_if.rep_we_o   <= 1'b1;
    mem_if.rep_id_o   <= 4'd2;
    mem_if.rep_data_o <= 48'h1_0001;
    @(posedge clk);
    @(posedge clk);
    mem_if.rep_we_o   <= 1'b0;
    mem_if.rep_id_o   <= '0;
    mem_if.rep_data_o <= '0;
    @(posedge clk);
    tb_check(collar.errors > errors_before, "two-cycle repair write flagged");

    // Engine reset in the cycle of a repair write
    errors_before = collar.errors;
    repair_under_reset(1'b1, 1'b0);
    tb_check(collar.errors == errors_before, "repair write finishing after an engine reset accepted");
    errors_before = collar.errors;
    repair_under_reset(1'b0, 1'b0);
    tb_check(collar.errors > errors_before, "repair write with mem_en_o low from the cycle start flagged");
    errors_before = collar.errors;
    repair_under_reset(1'b1, 1'b1);
    tb_check(collar.errors == errors_before,
             "repair write made whole at the second edge of an engine reset accepted (PAR-8a)");
    errors_before = collar.errors;
    repair_in_reset(5, 1);
    tb_check(collar.errors > errors_before, "repair write from the fourth edge of an engine reset flagged");
    errors_before = collar.errors;
    repair_in_reset(1, 2);
    tb_check(collar.errors > errors_before, "second repair write in an engine reset flagged");

    // mem_id_o leaves memory 2 between two of its operations
    other = new(3, 2, 8, 0, 0, 0, 1, 64'h31);
    collar.add_memory(other);
    errors_before = collar.errors;
    drive_op(1'b1, 1'b0, 1, 0, 1'b0, 1'b1, 1'b1);
    @(posedge clk);
    mem_if.mem_id_o <= 4'd3;
    @(posedge clk);
    mem_if.mem_id_o <= 4'd2;
    drive_op(1'b1, 1'b0, 1, 0, 1'b0, 1'b1, 1'b1);
    repeat (2) @(posedge clk);
    tb_check(collar.errors > errors_before, "mem_id_o change between operations flagged");

    // A repair that names a spare the memory lacks
    errors_before = collar.errors;
    @(posedge clk);
    mem_if.rep_we_o   <= 1'b1;
    mem_if.rep_id_o   <= 4'd2;
    mem_if.rep_data_o <= row_word(1, 0);
    @(posedge clk);
    mem_if.rep_we_o   <= 1'b0;
    mem_if.rep_id_o   <= '0;
    mem_if.rep_data_o <= '0;
    repeat (2) @(posedge clk);
    tb_check(collar.errors > errors_before, "repair with a missing spare flagged");

    // Repair applied as 11.1 gives it: the row wins over the IO
    model.load_repair(lhs_repair_t'(row_word(0, 5) | io_word(0, 3)));
    model.write(5, 64'hff);
    model.write(6, 64'hff);
    model.load_repair('0);
    model.write(5, 64'h00);
    model.write(6, 64'h00);
    model.load_repair(lhs_repair_t'(row_word(0, 5) | io_word(0, 3)));
    tb_check(model.read(5) == 64'hff, "spare row holds its word across repair changes");
    tb_check(model.read(6) == 64'h08, "spare IO replaces one bit of another row");
    collar.report = 1'b1;
    collar.errors = 0;
  endtask

  typedef struct {
    bit          we;
    bit          re;
    int unsigned addr;
    logic [63:0] data;
    bit          rep;
    bit          ready;
    bit          en;
  } port_case_t;

  task automatic drive_op(bit we, bit re, int unsigned addr, logic [63:0] data, bit rep,
                          bit ready, bit en);
    @(posedge clk);
    mem_if.mem_en_o      <= en;
    mem_if.mem_we_o      <= we;
    mem_if.mem_re_o      <= re;
    mem_if.mem_addr_o    <= MEM_ADDR_W'(addr);
    mem_if.mem_wdata_o   <= data;
    mem_if.rep_we_o      <= rep;
    mem_if.rep_id_o      <= rep ? 4'd2 : 4'd0;
    mem_if.rep_data_o    <= '0;
    mem_if.quiesce_ack_i <= ready;
    mem_if.clamp_o       <= ready;
    @(posedge clk);
    mem_if.mem_en_o      <= 1'b1;
    mem_if.mem_we_o      <= 1'b0;
    mem_if.mem_re_o      <= 1'b0;
    mem_if.mem_addr_o    <= '0;
    mem_if.mem_wdata_o   <= '0;
    mem_if.rep_we_o      <= 1'b0;
    mem_if.rep_id_o      <= '0;
    mem_if.quiesce_ack_i <= 1'b1;
    mem_if.clamp_o       <= 1'b1;
  endtask

  // One repair write in whose cycle the engine reset falls and takes mem_en_o
  // and mem_id_o down. The reset may already be low when the cycle starts.
  task automatic repair_under_reset(bit en_at_start, bit reset_at_start);
    if (reset_at_start) begin
      @(negedge clk);
      mem_if.part_rst_ni = 1'b0;
    end
    @(posedge clk);
    mem_if.mem_en_o    <= en_at_start;
    mem_if.mem_id_o    <= en_at_start ? 4'd2 : 4'd0;
    mem_if.rep_we_o    <= 1'b1;
    mem_if.rep_id_o    <= 4'd2;
    mem_if.rep_data_o  <= row_word(0, 5);
    #0.4;
    mem_if.part_rst_ni = 1'b0;
    mem_if.mem_en_o    = 1'b0;
    mem_if.mem_id_o    = '0;
    @(posedge clk);
    mem_if.rep_we_o    <= 1'b0;
    mem_if.rep_id_o    <= '0;
    mem_if.rep_data_o  <= '0;
    repeat (2) @(posedge clk);
    mem_if.part_rst_ni <= 1'b1;
    mem_if.mem_en_o    <= 1'b1;
    mem_if.mem_id_o    <= 4'd2;
    repeat (2) @(posedge clk);
  endtask

  // Single-cycle repair writes, the first sampled at edge edges_before + 1 of
  // an engine reset asserted between two edges, the next two edges later
  task automatic repair_in_reset(int unsigned edges_before, int unsigned writes);
    @(negedge clk);
    mem_if.part_rst_ni = 1'b0;
    mem_if.mem_en_o    = 1'b0;
    mem_if.mem_id_o    = '0;
    repeat (edges_before) @(posedge clk);
    for (int unsigned w = 0; w < writes; w++) begin
      if (w != 0) @(posedge clk);
      mem_if.rep_we_o   <= 1'b1;
      mem_if.rep_id_o   <= 4'd2;
      mem_if.rep_data_o <= row_word(0, 5);
      @(posedge clk);
      mem_if.rep_we_o   <= 1'b0;
      mem_if.rep_id_o   <= '0;
      mem_if.rep_data_o <= '0;
    end
    repeat (6) @(posedge clk);
    mem_if.part_rst_ni <= 1'b1;
    mem_if.mem_en_o    <= 1'b1;
    mem_if.mem_id_o    <= 4'd2;
    repeat (2) @(posedge clk);
  endtask

  task automatic expect_collar_error(string label, port_case_t port);
    int unsigned errors_before = collar.errors;
    drive_op(port.we, port.re, port.addr, port.data, port.rep, port.ready, port.en);
    repeat (6) @(posedge clk);
    tb_check(collar.errors > errors_before, $sformatf("collar flags %s", label));
  endtask

  // ===========================================================================
  // Descriptors
  // ===========================================================================

  // MBS-6 written out again from the table of 11.4, word by word
  function automatic bit descriptor_legal(logic [63:0] words[$]);
    mdesc_w0_t    w0 = words[0];
    march_elem_t  elem;
    mdesc_entry_t fields;
    lhs_repair_t  prior;
    int unsigned  rows;
    if (w0.magic != MDESC_MAGIC || w0.count == 0 || w0.count > 16 || w0.elements == 0
        || w0.elements > 8 || w0.backgrounds == 0 || w0.reserved != 0 || w0.reserved_b != 0
        || w0.reserved_c != 0) return 1'b0;
    for (int e = 0; e < 8; e++) begin
      elem = words[1+e/4][16*(e%4)+:16];
      if (e >= w0.elements) begin
        if (elem != 0) return 1'b0;
        continue;
      end
      if (elem.count == 0 || elem.count > 6) return 1'b0;
      for (int j = elem.count; j < 6; j++) if (elem.op[j] != 0) return 1'b0;
    end
    if (words[3] != 0) return 1'b0;
    if (words.size() < 4 + 2 * w0.count) return 1'b0;
    for (int i = 0; i < int'(w0.count); i++) begin
      fields = words[4+2*i];
      prior  = words[5+2*i][47:0];
      if (fields.addr_bits == 0 || fields.addr_bits > 16 || fields.width == 0 || fields.width > 64
          || fields.col_mux_log2 > fields.addr_bits || fields.spare_rows > 2
          || fields.spare_ios > 2 || fields.latency == 0 || fields.latency > 4
          || fields.reserved != 0 || fields.reserved_b != 0 || fields.reserved_c != 0
          || fields.reserved_d != 0 || fields.reserved_e != 0 || fields.reserved_f != 0
          || fields.reserved_g != 0) return 1'b0;
      if (words[5+2*i][63:48] != 0) return 1'b0;
      rows = (1 << fields.addr_bits) >> fields.col_mux_log2;
      for (int n = 0; n < 2; n++) begin
        if (prior.row[n].valid && (n >= fields.spare_rows || prior.row[n].row >= rows)) return 1'b0;
        if (!prior.row[n].valid && prior.row[n] != 0) return 1'b0;
        if (prior.io[n].valid && (n >= fields.spare_ios || prior.io[n].bit_index >= fields.width)) return 1'b0;
        if (!prior.io[n].valid && prior.io[n] != 0) return 1'b0;
      end
      if (prior.row[0].valid && prior.row[1].valid && prior.row[0].row == prior.row[1].row) return 1'b0;
      if (prior.io[0].valid && prior.io[1].valid && prior.io[0].bit_index == prior.io[1].bit_index)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic test_desc();
    lhs_mem_desc desc;
    logic [63:0] words[$];
    int unsigned ops_seen[int unsigned];
    int unsigned widths = 0;

    repeat (40) begin
      desc = new();
      desc.max_addr_bits = 16;
      if (!desc.randomize()) $fatal(1, "descriptor randomization failed");
      desc.words(words);
      tb_check(descriptor_legal(words), {"random descriptor is legal: ", desc.describe()});
      tb_check(words.size() == 4 + 2 * desc.count, "descriptor length");
      tb_check(desc.cfg().count == desc.count && desc.cfg().elem[0] == desc.elem[0],
               "header fields");
      ops_seen[desc.ops_per_address() > 20] = 1;
      for (int i = 0; i < int'(desc.count); i++) if (desc.entry[i].width == 64) widths++;

      // Every violation, on a copy of the same descriptor
      for (int kind = 1; kind <= MDV_LAST; kind++) begin
        desc.make_violation(lhs_mdesc_violation_e'(kind), $urandom % desc.count);
        desc.words(words);
        tb_check(!descriptor_legal(words), $sformatf("violation %s breaks MBS-6",
                                                    lhs_mdesc_violation_e'(kind)));
        desc.violation = MDV_NONE;
      end
    end
    desc = new();
    desc.words(words);
    tb_check(descriptor_legal(words) && desc.ops_per_address() == 10, "March C- preset");
    tb_check(widths > 4, "random widths reach 64");
  endtask

  // ===========================================================================
  // Large memory
  // ===========================================================================

  task automatic test_large();
    lhs_mem_desc  desc;
    lhs_mem_model model;
    lhs_mbist_ref reference;
    desc  = march_desc(16, 64, 3, 2, 2, 1'b1);
    model = new(0, 16, 64, 3, 2, 2, 1, 64'h40);
    model.add_fault(lhs_mem_fault::stuck_at(40000, 63, 1'b1));
    model.add_fault(lhs_mem_fault::io_fault(17, 1'b0));
    reference = run_model(desc, model);
    tb_check(reference.result[0].record.outcome == MEM_REPAIRED
             && reference.result[0].record.repair.io[0].valid
             && reference.result[0].record.repair.io[0].bit_index == 17
             && reference.result[0].record.repair.row[0].valid
             && reference.result[0].record.repair.row[0].row == 40000 >> 3,
             {"65,536 words: ", reference.describe(0)});
    tb_check(reference.result[0].ops == 2 * 10 * 65536, "65,536 words: operation count");

    // Bit 17 fails in every r1 (elements 2 and 4), word 40000 in every r0
    // (elements 1, 3 and 5)
    tb_check(reference.result[0].record.fail_count == 16'hffff,
             "65,536 words: fail count saturates");
    tb_check(reference.result[0].record.fail_addr == 40000
             && reference.result[0].record.fail_element == 1
             && reference.result[0].record.fail_bits == 64'h8000_0000_0000_0000,
             "65,536 words: first fail");
    tb_check(reference.result[0].record.bad_spares == 0 && reference.result[0].loads.size() == 2,
             "65,536 words: no bad spare, two loads");
    tb_check(reference.result[0].search_repairable, "65,536 words: the search finds a repair");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int    seed;
    string test_name;

    `LHS_TB_SEED(seed)
    if (!$value$plusargs("test=%s", test_name)) test_name = "hand";
    collar = new(mem_if, "collar");
    mem_if.mem_en_o      = 1'b0;
    mem_if.mem_id_o      = '0;
    mem_if.mem_addr_o    = '0;
    mem_if.mem_we_o      = 1'b0;
    mem_if.mem_re_o      = 1'b0;
    mem_if.mem_wdata_o   = '0;
    mem_if.rep_we_o      = 1'b0;
    mem_if.rep_id_o      = '0;
    mem_if.rep_data_o    = '0;
    mem_if.quiesce_req_o = 1'b0;
    mem_if.quiesce_ack_i = 1'b0;
    mem_if.clamp_o       = 1'b0;
    mem_if.part_reset_o  = 1'b0;
    mem_if.part_por_ni   = 1'b1;
    mem_if.part_rst_ni   = 1'b1;
    fork
      collar.run();
    join_none
    repeat (2) @(posedge clk);

    case (test_name)
      "hand":     test_hand();
      "analysis": test_analysis();
      "collar":   test_collar();
      "desc":     test_desc();
      "large":    test_large();
      default:    tb_error($sformatf("unknown test %s", test_name));
    endcase

    repeat (4) @(posedge clk);
    if (tb_errors == 0 && tb_checks > 5) begin
      $display("%0d checks", tb_checks);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors, %0d checks", tb_errors, tb_checks);
    end
    $finish;
  end

endmodule
