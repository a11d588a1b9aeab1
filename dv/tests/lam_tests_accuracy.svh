// ACCURACY OF POSTED FP REDUCTIONS

class lam_accuracy_case;
  line_t line;
  int unsigned count;  // contributions named by the file
  logic [DATA_W-1:0] contributions[$];
  logic [DATA_W-1:0] sum;  // correctly rounded exact sum of each element
  lam_probe read;
endclass

// FP32 and BF16 lines start at zero, take 1 to 1,024 (BF16 up to 256)
// posted contributions from all hosts, and are read back. Every stored
// element is compared in ulps with the exact sum from the case files.
class target_accuracy_test extends lam_model_test;
  localparam real AccuracyLimit = 99.9;  // percent of stored elements within 1 ulp

  string cases_dir = "dv/tests/cases";

  // CASE FILES
  function void load(string name, ref lam_accuracy_case cases[$]);
    string path = {cases_dir, "/", name};
    string text;
    lam_accuracy_case item;
    int fd = $fopen(path, "r");

    if (fd == 0) begin
      check(1'b0, $sformatf("cannot open %s", path));
      return;
    end
    while ($fgets(text, fd) > 0) begin
      int unsigned count;
      logic [DATA_W-1:0] word;
      if (text.len() <= 1 || text[0] == "#") continue;
      if ($sscanf(text, "line %d", count) == 1) begin
        item = new();
        item.count = count;
        cases.push_back(item);
      end else if (item != null && $sscanf(text, "sum %h", word) == 1) begin
        item.sum = word;
      end else if (item != null && $sscanf(text, "%h", word) == 1) begin
        item.contributions.push_back(word);
      end else begin
        check(1'b0, $sformatf("%s: line not understood: %s", path, text));
      end
    end
    $fclose(fd);
    foreach (cases[i])
      check(cases[i].contributions.size() == cases[i].count,
            $sformatf("%s: case %0d names %0d contributions and holds %0d", path, i, cases[i].count,
                      cases[i].contributions.size()));
    check(cases.size() > 0, $sformatf("%s holds no case", path));
  endfunction

  // ULPS
  // Sign and magnitude mapped onto one integer line, so that the distance
  // across zero is counted too.
  function longint ordered(logic [31:0] bits, int unsigned width);
    longint magnitude = longint'(bits & ((32'd1 << (width - 1)) - 1));
    return bits[width-1] ? -magnitude : magnitude;
  endfunction

  function longint unsigned ulps(logic [31:0] stored, logic [31:0] exact, int unsigned width);
    longint distance = ordered(stored, width) - ordered(exact, width);
    return distance < 0 ? -distance : distance;
  endfunction

  function logic [31:0] element(logic [DATA_W-1:0] data, int unsigned index, int unsigned width);
    logic [31:0] mask = width == 32 ? 32'hFFFF_FFFF : 32'h0000_FFFF;
    return 32'(data >> (width * index)) & mask;
  endfunction

  function string hex(logic [31:0] bits, int unsigned width);
    return width == 32 ? $sformatf("0x%08h", bits) : $sformatf("0x%04h", bits[15:0]);
  endfunction

  // Counts the elements of each line within 1 ulp and prints every miss.
  function int unsigned count_close(string format, lam_accuracy_case cases[$], int unsigned width,
                                    ref int unsigned stored);
    int unsigned good = 0;
    foreach (cases[i]) begin
      lam_accuracy_case item = cases[i];
      bit readable = item.read.responded && item.read.rsp.status == ST_OK && !item.read.rsp.poison;
      for (int e = 0; e < DATA_W / width; e++) begin
        logic [31:0] value = element(item.read.rsp.data, e, width);
        logic [31:0] exact = element(item.sum, e, width);
        stored++;
        if (readable && ulps(value, exact, width) <= 1) begin
          good++;
        end else if (!readable) begin
          $display("miss: %s line 0x%0h element %0d (%0d contributions): READ %s, status %s, poison %b", format,
                   item.line, e, item.count, item.read.responded ? "answered" : "not answered",
                   item.read.rsp.status.name(), item.read.rsp.poison);
        end else begin
          $display("miss: %s line 0x%0h element %0d (%0d contributions): stored %s, exact sum %s, %0d ulps", format,
                   item.line, e, item.count, hex(value, width), hex(exact, width), ulps(value, exact, width));
        end
      end
    end
    return good;
  endfunction

  function void report_accuracy(string format, lam_accuracy_case cases[$], int unsigned width);
    int unsigned stored = 0;
    int unsigned good;
    real percent;
    bit met;
    string figure;
    string verdict;

    good = count_close(format, cases, width, stored);
    percent = stored == 0 ? 0.0 : 100.0 * real'(good) / real'(stored);
    met = percent >= AccuracyLimit;
    verdict = met ? "met" : "missed";
    if (!env.sb.combine) verdict = {verdict, " (for information only, the target applies with LAM_COMBINE)"};
    figure = $sformatf("%0.3f %% of %0d stored elements within 1 ulp of the exact sum", percent, stored);
    $display("TARGET target_accuracy_%s: %s, required >= %0.3f, %s", format, figure, AccuracyLimit, verdict);
    if (env.sb.combine) check(met, $sformatf("target target_accuracy_%s missed", format));
  endfunction

  // STIMULUS
  virtual task run();
    lam_accuracy_case f32_cases[$];
    lam_accuracy_case bf16_cases[$];
    lam_accuracy_case all[$];
    lam_etype_e etypes[$];
    int unsigned longest = 0;

    void'($value$plusargs("cases=%s", cases_dir));
    load("accuracy_f32.txt", f32_cases);
    if (env.sb.half) load("accuracy_bf16.txt", bf16_cases);
    if (failed) return;
    begin_test();

    foreach (f32_cases[i]) begin
      f32_cases[i].line = make_line(i % 2, (i / 2) % sets(), 6000 + i);
      all.push_back(f32_cases[i]);
      etypes.push_back(ET_F32);
    end
    foreach (bf16_cases[i]) begin
      bf16_cases[i].line = make_line(i % 2, (i / 2) % sets(), 6200 + i);
      all.push_back(bf16_cases[i]);
      etypes.push_back(ET_BF16);
    end

    // every line starts at +0
    foreach (all[i]) send(i % NUM_HOSTS, write_req(all[i].line, '0));
    wait_quiet();

    // contributions of all lines interleaved, each line's spread over the hosts
    foreach (all[i]) if (all[i].count > longest) longest = all[i].count;
    for (int k = 0; k < longest; k++) begin
      foreach (all[i]) begin
        if (k < all[i].contributions.size())
          send((i + k) % NUM_HOSTS, request(OP_FADD_P, etypes[i], addr_of(all[i].line), '1, all[i].contributions[k]));
      end
    end
    wait_quiet();

    foreach (all[i]) all[i].read = issue(i % NUM_HOSTS, read_req(all[i].line));
    wait_quiet();

    report_accuracy("f32", f32_cases, 32);
    if (env.sb.half) report_accuracy("bf16", bf16_cases, 16);
    else $display("TARGET target_accuracy_bf16: not measured, FADD_P.BF16 is not in this build (LAM_HALF off)");
  endtask
endclass
