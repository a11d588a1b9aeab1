// PIPELINE FORWARDING

// Hits on different lines of one slice enter the pipeline in consecutive
// cycles, so the stages ahead of each slot hold other lines. Every FETCH_ADD
// and READ must see its own line only.
class hits_back_to_back_test extends lam_test;
  virtual task run();
    line_t lines[$];
    start();
    for (int i = 0; i < 32; i++) lines.push_back(make_line(i % NUM_SLICES, i / NUM_SLICES, 5600 + i));
    foreach (lines[i]) send(i % NUM_HOSTS, fetch_add_req(lines[i], 0, 1));
    wait_quiet();

    // In each round the eight hosts take eight lines of one slice.
    for (int round = 0; round < 24; round++) begin
      foreach (env.hosts[h]) begin
        line_t line = lines[(2 * h + 3 * round) % lines.size()];
        send(h, round % 3 == 2 ? read_req(line) : fetch_add_req(line, $urandom_range(7), {$urandom, $urandom}));
      end
    end
    wait_quiet();
  endtask
endclass
