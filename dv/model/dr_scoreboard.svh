// DAC sample scoreboard
class dr_scoreboard;

  int unsigned report_limit = 10;
  longint unsigned compared;
  longint unsigned nonzero;
  longint unsigned mismatches;
  longint unsigned compared_per_path[DR_MAX_PATHS];
  longint unsigned mismatches_per_path[DR_MAX_PATHS];
  string name;

  function new(string report_name = "scoreboard");
    name = report_name;
    compared = 0;
    nonzero = 0;
    mismatches = 0;
    foreach (compared_per_path[p]) begin
      compared_per_path[p] = 0;
      mismatches_per_path[p] = 0;
    end
  endfunction

  function void compare(int path, longint cycle, dr_iq_t expected[DR_LANES], logic [1:0][31:0] seen);
    for (int lane = 0; lane < DR_LANES; lane++) begin
      compared++;
      compared_per_path[path]++;
      if (expected[lane] != '0) nonzero++;
      if (seen[lane] !== 32'(expected[lane])) begin
        dr_iq_t observed;
        observed = seen[lane];
        mismatches++;
        mismatches_per_path[path]++;
        if (mismatches <= report_limit)
          $display("%s: mismatch path %0d cycle %0d lane %0d expected I %0d Q %0d seen I %0d Q %0d",
                   name, path, cycle, lane, int'(expected[lane].i), int'(expected[lane].q),
                   int'(observed.i), int'(observed.q));
      end
    end
  endfunction

  // dac_valid must be high in every cycle once the path is out of reset
  function void compare_valid(int path, longint cycle, bit expected, logic seen);
    compared++;
    compared_per_path[path]++;
    if (seen !== expected) begin
      mismatches++;
      mismatches_per_path[path]++;
      if (mismatches <= report_limit)
        $display("%s: dac_valid mismatch path %0d cycle %0d expected %0b seen %b", name, path,
                 cycle, expected, seen);
    end
  endfunction

  function void summary();
    for (int p = 0; p < DR_MAX_PATHS; p++)
      if (compared_per_path[p] > 0)
        $display("%s: path %0d compared %0d mismatches %0d", name, p, compared_per_path[p],
                 mismatches_per_path[p]);
    $display("%s: compared %0d (nonzero %0d) mismatches %0d", name, compared, nonzero,
             mismatches);
    if (compared == 0) $display("%s: nothing was compared", name);
  endfunction

endclass
