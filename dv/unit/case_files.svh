// Clock, watchdog and case files of the engine unit benches

logic clk;
longint unsigned cycle;

initial begin
  clk = 1'b0;
  forever #1 clk = ~clk;
end

initial cycle = 0;
always @(posedge clk) cycle <= cycle + 1;

function automatic void fail_now(string message);
  $display("%s", message);
  $display("FAIL");
  $fatal(1);
endfunction

always @(posedge clk) begin
  if (cycle > WATCHDOG_CYCLES) fail_now($sformatf("watchdog expired at cycle %0d", cycle));
end

// Opens +cases= for reading and +results= for writing
function automatic void open_case_files(output int case_file, output int result_file);
  string case_path;
  string result_path;
  if (!$value$plusargs("cases=%s", case_path) || !$value$plusargs("results=%s", result_path))
    fail_now("missing +cases= or +results=");
  case_file   = $fopen(case_path, "r");
  result_file = $fopen(result_path, "w");
  if (case_file == 0 || result_file == 0)
    fail_now($sformatf("cannot open %s or %s", case_path, result_path));
endfunction

// Closes both files and ends the run
function automatic void close_case_files(int case_file, int result_file);
  $fclose(case_file);
  $fclose(result_file);
  $display("simulation finished");
  $finish;
endfunction

// Correlator case header: id, enables, samples, gaps, eight orders, eight
// sample delays, eight bin delays and the cycles to a reset (0 for none)
localparam int unsigned CORR_FIELDS = 29;

typedef struct {
  int id;
  int samples;
  bit gaps;
  int reset_after;
  dr_corr_req_t request;
} corr_case_t;

// Reads the next correlator case with its sample pairs, 0 at the end
function automatic bit read_corr_case(int case_file, output corr_case_t info,
                                      output dr_iq_t reference[$], output dr_iq_t observation[$]);
  string word;
  int fields[CORR_FIELDS];
  int values[4];
  info = '{default: 0};
  reference.delete();
  observation.delete();
  if ($fscanf(case_file, "%s", word) != 1 || word == "end") return 0;
  foreach (fields[field])
  if ($fscanf(case_file, "%d", fields[field]) != 1) fail_now("bad case header");

  info.id = fields[0];
  info.samples = fields[2];
  info.gaps = fields[3] != 0;
  info.reset_after = fields[28];
  info.request = '0;
  info.request.structure.enable = fields[1][DR_MAX_BRANCHES-1:0];
  for (int branch = 0; branch < DR_MAX_BRANCHES; branch++) begin
    info.request.order[branch] = DR_ORDER_W'(fields[4+branch]);
    info.request.structure.sample_delay[branch] = DR_DELAY_W'(fields[12+branch]);
    info.request.structure.bin_delay[branch] = DR_DELAY_W'(fields[20+branch]);
  end

  for (int n = 0; n < info.samples; n++) begin
    if ($fscanf(case_file, "%d %d %d %d", values[0], values[1], values[2], values[3]) != 4)
      fail_now($sformatf("bad sample line in case %0d", info.id));
    reference.push_back('{i: DR_SAMPLE_W'(values[0]), q: DR_SAMPLE_W'(values[1])});
    observation.push_back('{i: DR_SAMPLE_W'(values[2]), q: DR_SAMPLE_W'(values[3])});
  end
  return 1;
endfunction
