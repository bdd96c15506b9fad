// Unit testbench of the error log: repeats by copy, healed flags, pops and copy heal requests.
module tb_esn_scrub;
  import esn_pkg::*;

  logic clk;
  logic rst_n;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned cycle_count;

  always @(posedge clk) cycle_count <= cycle_count + 1;

  // DUT PORTS
  esn_slot_t    [    NumStages-1:0] intake_slot;
  esn_err_rpt_t [NumErrSources-1:0] units_scrub_err;
  logic         [   NumEngines-1:0] pfxmgr_scrub_drop;
  logic         [  StrideAddrW-1:0] scrub_intake_row;
  esn_err_rpt_t                     scrub_host_log_head;
  logic                             host_scrub_log_pop;
  logic         [ LogOverflowW-1:0] scrub_host_overflow;
  logic                             host_scrub_overflow_clear;
  logic                             scrub_host_logged;
  logic                             scrub_host_log_healed;
  esn_err_rpt_t                     scrub_update_logged;
  esn_err_rpt_t                     scrub_update_heal_req;
  esn_err_rpt_t                     scrub_update_popped;
  esn_err_rpt_t                     update_scrub_healed;

  esn_scrub dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .intake_adv               (1'b0),
      .intake_slot              (intake_slot),
      .units_scrub_err          (units_scrub_err),
      .pfxmgr_scrub_drop        (pfxmgr_scrub_drop),
      .scrub_intake_row         (scrub_intake_row),
      .scrub_host_log_head      (scrub_host_log_head),
      .host_scrub_log_pop       (host_scrub_log_pop),
      .scrub_host_overflow      (scrub_host_overflow),
      .host_scrub_overflow_clear(host_scrub_overflow_clear),
      .scrub_host_logged        (scrub_host_logged),
      .scrub_host_log_healed    (scrub_host_log_healed),
      .scrub_update_logged      (scrub_update_logged),
      .scrub_update_heal_req    (scrub_update_heal_req),
      .scrub_update_popped      (scrub_update_popped),
      .update_scrub_healed      (update_scrub_healed)
  );

  int unsigned errors;

  task automatic fail(input string what);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle_count, what);
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  function automatic esn_err_rpt_t report(input int copy, input int table_id, input int part,
                                          input int row);
    return
    '{
        valid: 1'b1,
        copy: CopyW'(copy),
        table_id: 6'(table_id),
        part: ErrPartW'(part),
        row: ErrRowW'(row)
    }
    ;
  endfunction

  // MONITORS
  esn_err_rpt_t heal_reqs[$];
  esn_err_rpt_t pops_seen[$];
  int unsigned logged_count;

  always @(posedge clk) begin
    if (rst_n) begin
      if (scrub_update_heal_req.valid) heal_reqs.push_back(scrub_update_heal_req);
      if (scrub_update_popped.valid) pops_seen.push_back(scrub_update_popped);
      if (scrub_host_logged) logged_count++;
      if ((NumLanes == 1) && (scrub_update_heal_req != '0))
        fail("copy heal request in the single-lane build");
    end
  end

  // DRIVERS
  // Reports of several sources in one cycle, from the units' registers.
  task automatic send(input int sources[$], input esn_err_rpt_t reports[$]);
    @(negedge clk);
    foreach (sources[index]) units_scrub_err[sources[index]] = reports[index];
    @(negedge clk);
    units_scrub_err = '0;
  endtask

  task automatic settle();
    repeat (6) @(negedge clk);
  endtask

  task automatic healed(input esn_err_rpt_t part);
    @(negedge clk);
    update_scrub_healed = part;
    @(negedge clk);
    update_scrub_healed = '0;
  endtask

  // Pops the head, which must be the entry expected, with its healed flag.
  task automatic pop_expect(input esn_err_rpt_t entry, input logic flag, input string what);
    @(negedge clk);
    if (scrub_host_log_head !== entry) begin
      fail($sformatf("%s: head %h, expected %h", what, scrub_host_log_head, entry));
    end
    if (scrub_host_log_healed !== flag) begin
      fail($sformatf("%s: healed flag %b, expected %b", what, scrub_host_log_healed, flag));
    end
    pops_seen.delete();
    host_scrub_log_pop = 1'b1;
    @(negedge clk);
    host_scrub_log_pop = 1'b0;
    @(negedge clk);
    if ((pops_seen.size() != 1) || (pops_seen[0] !== entry)) begin
      fail($sformatf("%s: popped notices %p", what, pops_seen));
    end
  endtask

  // Pops every entry, with its healed flag, in log order.
  task automatic pop_all(output esn_err_rpt_t entries[$], output logic flags[$]);
    entries.delete();
    flags.delete();
    @(negedge clk);
    while (scrub_host_log_head.valid) begin
      entries.push_back(scrub_host_log_head);
      flags.push_back(scrub_host_log_healed);
      host_scrub_log_pop = 1'b1;
      @(negedge clk);
      host_scrub_log_pop = 1'b0;
      @(negedge clk);
    end
  endtask

  task automatic expect_reqs(input esn_err_rpt_t expected[$], input string what);
    if (NumLanes == 1) expected.delete();
    if (heal_reqs != expected)
      fail($sformatf("%s: heal requests %p, expected %p", what, heal_reqs, expected));
    heal_reqs.delete();
  endtask

  // MAIN
  initial begin
    esn_err_rpt_t part_copy0;
    esn_err_rpt_t part_copy1;
    esn_err_rpt_t other;
    esn_err_rpt_t first_round[$];
    esn_err_rpt_t none[$];
    int unsigned logged_before;
    int unsigned overflow_before;

    errors = 0;
    cycle_count = 0;
    intake_slot = '0;
    units_scrub_err = '0;
    pfxmgr_scrub_drop = '0;
    host_scrub_log_pop = 1'b0;
    host_scrub_overflow_clear = 1'b0;
    update_scrub_healed = '0;
    logged_count = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // REPEATS BY COPY
    // In the dual-lane build a report of the other copy is another entry.
    part_copy0 = report(0, 5, 1, 7);
    part_copy1 = report(NumLanes - 1, 5, 1, 7);
    other = report(0, 5, 2, 7);
    send('{ErrSrcBvmem}, '{part_copy0});
    send('{ErrSrcBvmem}, '{part_copy0});
    send('{ErrSrcBvmem}, '{part_copy1});
    send('{ErrSrcBvmem}, '{other});
    settle();
    if (logged_count != ((NumLanes > 1) ? 3 : 2))
      fail($sformatf("%0d entries logged", logged_count));
    expect_reqs('{part_copy0, part_copy0, part_copy1, other}, "stride reports");

    // HEALED FLAGS
    // A heal of the part flags the entries of both copies, whatever the
    // copy field of the notice, and no other entry.
    healed(report(NumLanes - 1, 5, 1, 7));
    pop_expect(part_copy0, 1'b1, "first copy after its heal");
    if (NumLanes > 1) pop_expect(part_copy1, 1'b1, "second copy after its heal");
    pop_expect(other, 1'b0, "other part of the row");
    if (scrub_host_log_head.valid || scrub_host_log_healed) fail("log not empty after the pops");

    // a popped part is logged again, unflagged
    send('{ErrSrcBvmem}, '{part_copy0});
    settle();
    pop_expect(part_copy0, 1'b0, "part logged again after its pop");
    heal_reqs.delete();

    // a healed entry keeps its flag while later entries are logged
    send('{ErrSrcBvmem}, '{part_copy0});
    settle();
    healed(part_copy0);
    send('{ErrSrcBvmem}, '{other});
    send('{ErrSrcRange}, '{report(0, 20, 3, 11)});
    settle();
    pop_expect(part_copy0, 1'b1, "healed entry after two later entries");
    pop_expect(other, 1'b0, "entry logged after the heal");
    pop_expect(report(0, 20, 3, 11), 1'b0, "second entry logged after the heal");
    heal_reqs.delete();

    // NOTICE MEETS WAITING REPORTS
    // Eight sources report in one cycle, so all but the first wait for the
    // log. The notice of one part follows after a growing delay, and every
    // entry of that part must show healed once logged, wherever the report
    // waited when the notice came.
    for (int delay = 1; delay <= 12; delay++) begin
      int           sources        [$];
      esn_err_rpt_t reports        [$];
      esn_err_rpt_t entries        [$];
      logic         flags          [$];
      esn_err_rpt_t target;
      int unsigned  target_entries;

      target = report(0, 12, 2, delay);
      sources = '{
          ErrSrcVmap,
          ErrSrcSipPfx,
          ErrSrcDipPfx,
          ErrSrcSipPfxmgr,
          ErrSrcDipPfxmgr,
          ErrSrcBvmem,
          ErrSrcRange,
          ErrSrcAction
      };
      reports = '{
          report(0, 14, 0, delay),
          report(0, 15, 0, delay),
          report(0, 16, 0, delay),
          report(0, 17, 0, delay),
          report(0, 12, 3, delay),
          target,
          (NumLanes > 1) ? report(1, 12, 2, delay) : report(0, 13, 2, delay),
          report(0, 12, 2, delay + 1)
      };
      @(negedge clk);
      foreach (sources[index]) units_scrub_err[sources[index]] = reports[index];
      @(negedge clk);
      units_scrub_err = '0;
      repeat (delay - 1) @(negedge clk);
      update_scrub_healed = target;
      @(negedge clk);
      update_scrub_healed = '0;
      repeat (16) @(negedge clk);

      pop_all(entries, flags);
      if (entries.size() != reports.size())
        fail($sformatf("delay %0d: %0d entries logged", delay, entries.size()));
      target_entries = 0;
      foreach (entries[index]) begin
        logic expected;
        expected = (entries[index].table_id == target.table_id) &&
            (entries[index].part == target.part) && (entries[index].row == target.row);
        if (expected) target_entries++;
        if (flags[index] !== expected) begin
          fail($sformatf("delay %0d: %h healed %b", delay, entries[index], flags[index]));
        end
      end
      if (target_entries != NumLanes)
        fail($sformatf("delay %0d: %0d entries of the healed part", delay, target_entries));
    end
    heal_reqs.delete();

    // COPY HEAL REQUESTS
    // Only copied tables ask, one report a cycle.
    send('{ErrSrcSipPfx, ErrSrcVmap, ErrSrcUpdate},
         '{report(0, 25, 0, 3), report(0, 27, 0, 3), report(0, 30, 0, 3)});
    settle();
    expect_reqs(none, "stash, value map and rule table");
    send('{ErrSrcBvmem, ErrSrcAction}, '{report(0, 12, 0, 9), report(NumLanes - 1, 29, 0, 9)});
    settle();
    first_round = heal_reqs;
    heal_reqs.delete();
    send('{ErrSrcBvmem, ErrSrcAction}, '{report(0, 12, 0, 9), report(NumLanes - 1, 29, 0, 9)});
    settle();
    if (NumLanes > 1) begin
      if ((first_round.size() != 1) || (heal_reqs.size() != 1) || (first_round[0] == heal_reqs[0])) begin
        fail($sformatf("two sources in two rounds asked %p then %p", first_round, heal_reqs));
      end
    end
    heal_reqs.delete();
    send('{ErrSrcSipPfx, ErrSrcDipPfx, ErrSrcRange},
         '{report(0, 23, 4, 1), report(0, 24, 0, 2), report(0, 20, 1, 3)});
    settle();
    if ((NumLanes > 1) && (heal_reqs.size() != 1))
      fail($sformatf("three sources asked %p", heal_reqs));
    heal_reqs.delete();
    while (scrub_host_log_head.valid) begin
      @(negedge clk);
      host_scrub_log_pop = 1'b1;
      @(negedge clk);
      host_scrub_log_pop = 1'b0;
    end

    // A full log drops the report but not its heal request.
    for (int row = 0; row < LogDepth; row++) send('{ErrSrcRange}, '{report(0, 19, 0, row)});
    settle();
    heal_reqs.delete();
    logged_before   = logged_count;
    overflow_before = scrub_host_overflow;
    send('{ErrSrcRange}, '{report(0, 19, 0, 100)});
    send('{ErrSrcRange}, '{report(0, 19, 0, 0)});
    settle();
    if (logged_count != logged_before) fail("a report entered the full log");
    if (scrub_host_overflow != overflow_before + 1) fail("the full-log drop was not counted once");
    expect_reqs('{report(0, 19, 0, 100), report(0, 19, 0, 0)}, "full log and repeat");

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (20000) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
