// ERROR LOG REPORTING TESTS

// Entries logged over a number of rounds, each popped when read, so a
// persistent error shows up in every round that follows its report.
task automatic log_rounds(input int unsigned rounds, input int unsigned gap,
                          output logic [31:0] distinct[$]);
  logic [31:0] entries[$];
  logic [31:0] all[$];
  /* verilator unroll_disable */
  for (int r = 0; r < rounds; r++) begin
    run_cycles(gap);
    read_log(entries);
    /* verilator unroll_disable */
    foreach (entries[i]) all.push_back(entries[i]);
  end
  log_distinct(all, distinct);
endtask

// Two persistent stride faults at the same row in small strides 0 and 1
// (tables 3 and 4, both 512 rows), each in a column that holds a rule so no
// heal clears it. No key runs, so only the scrub reads the rows. Alone, the
// table 4 fault is logged again after every pop. With the table 3 fault
// beside it, both must still be logged, or the one not logged must be
// counted in ERR_OVERFLOW.
task automatic test_log_same_row();
`ifdef ESN_FAULT_INJECT
  localparam int unsigned Rounds = 4;
  localparam int unsigned Gap = 700;  // more than one scrub pass of 512 idle slots
  int unsigned indices[$];
  int unsigned held[$];
  int unsigned row;
  int unsigned column;
  logic [31:0] entry_low;
  logic [31:0] entry_high;
  logic [31:0] distinct[$];
  logic [31:0] none[$];
  logic [31:0] value;
  bit          seen_low;
  bit          seen_high;

  prot_setup();
  load_plain_rules(6, indices);
  committed_columns(held);
  require(held.size() == indices.size(), $sformatf("%0d committed columns for %0d rules",
                                                   held.size(), indices.size()));
  row = $urandom_range(511, 0);
  column = held[pick(held.size())];
  entry_low = err_word(3, row, column / PartBits);
  entry_high = err_word(4, row, column / PartBits);
  run_cycles(Gap);
  expect_log(none, "before the flips");

  // the table 4 fault alone comes back after each pop
  fault.inject_flip(4, row, column);
  log_rounds(Rounds, Gap, distinct);
  $display("log_same_row: table 4 row %0d column %0d alone, logged%s", row, column,
           log_text(distinct));
  seen_high = 0;
  /* verilator unroll_disable */
  foreach (distinct[i]) seen_high |= distinct[i] == entry_high;
  require(seen_high, $sformatf("table 4 row %0d alone: 0x%08h never logged, log held%s", row,
                               entry_high, log_text(distinct)));

  // the same row of table 3 turns bad as well
  fault.inject_flip(3, row, column);
  run_cycles(Gap);
  read_log(distinct);
  log_rounds(Rounds, Gap, distinct);
  host.read(RegErrOverflow, value);
  $display("log_same_row: tables 3 and 4 row %0d column %0d, logged%s, ERR_OVERFLOW %0d", row,
           column, log_text(distinct), value[15:0]);
  seen_low = 0;
  seen_high = 0;
  /* verilator unroll_disable */
  foreach (distinct[i]) begin
    seen_low |= distinct[i] == entry_low;
    seen_high |= distinct[i] == entry_high;
  end
  require(seen_low, $sformatf("table 3 row %0d: 0x%08h never logged", row, entry_low));
  require(seen_high || value[15:0] != 0,
          $sformatf({"table 4 row %0d: 0x%08h no longer logged over %0d scrub rounds once ",
                     "table 3 row %0d also reads bad, and ERR_OVERFLOW is 0"}, row, entry_high,
                    Rounds, row));
  pass();
`else
  $display("TEST SKIPPED");
  $finish;
`endif
endtask
