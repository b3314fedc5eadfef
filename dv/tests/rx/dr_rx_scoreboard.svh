// Receive port scoreboard: attenuator code and every stream, cycle by cycle
class dr_rx_scoreboard;
  int unsigned     report_limit                                            = 10;
  string           name;

  longint unsigned cycles;
  longint unsigned beats;
  longint unsigned nonzero_beats;
  longint unsigned window_beats;
  longint unsigned frame_start_beats;
  longint unsigned mismatches;
  longint unsigned atten_mismatches;
  longint unsigned beats_per_stream       [DR_MAX_PATHS][DR_MAX_CARRIERS];
  longint unsigned offered_cycles         [DR_MAX_PATHS][DR_MAX_CARRIERS];
  longint unsigned frame_starts_per_stream[DR_MAX_PATHS][DR_MAX_CARRIERS];

  function new(string report_name = "rx scoreboard");
    name = report_name;
  endfunction

  local function void complain(string text);
    mismatches++;
    if (mismatches <= report_limit) $display("%s: %s", name, text);
  endfunction

  // One path in one cycle: the model's outputs against the ports
  function void compare(int p, longint cycle, bit [DR_ATTEN_W-1:0] atten,
                        input bit tvalid[DR_MAX_CARRIERS],
                        input logic [31:0] tdata[DR_MAX_CARRIERS],
                        input logic [DR_RX_TUSER_W-1:0] tuser[DR_MAX_CARRIERS],
                        input dr_rx_ports_t ports, input int carriers);
    cycles++;
    if (ports.rx_atten[p] !== atten) begin
      atten_mismatches++;
      complain($sformatf(
               "path %0d cycle %0d: rx_atten %0d, model %0d", p, cycle, ports.rx_atten[p], atten));
    end
    for (int c = 0; c < carriers; c++) begin
      if (ports.tvalid[p][c] !== tvalid[c]) begin
        complain($sformatf(
                 "path %0d carrier %0d cycle %0d: tvalid %0b, model %0b",
                 p,
                 c,
                 cycle,
                 ports.tvalid[p][c],
                 tvalid[c]
                 ));
        continue;
      end
      if (!tvalid[c]) continue;
      offered_cycles[p][c]++;
      if (ports.tdata[p][c] !== tdata[c] || ports.tuser[p][c] !== tuser[c]) begin
        complain($sformatf(
                 "path %0d carrier %0d cycle %0d: beat I %0d Q %0d tuser %02b, model I %0d Q %0d tuser %02b",
                 p,
                 c,
                 cycle,
                 $signed(
                     ports.tdata[p][c][15:0]
                 ),
                 $signed(
                     ports.tdata[p][c][31:16]
                 ),
                 ports.tuser[p][c],
                 $signed(
                     tdata[c][15:0]
                 ),
                 $signed(
                     tdata[c][31:16]
                 ),
                 tuser[c]
                 ));
        continue;
      end
      if (!ports.tready[p][c]) continue;
      beats++;
      beats_per_stream[p][c]++;
      if (tdata[c] != 0) nonzero_beats++;
      if (tuser[c][DR_RX_TUSER_WINDOW]) window_beats++;
      if (tuser[c][DR_RX_TUSER_FRAME_START]) begin
        frame_start_beats++;
        frame_starts_per_stream[p][c]++;
      end
    end
  endfunction

  function void summary(int paths, int carriers);
    for (int p = 0; p < paths; p++)
    for (int c = 0; c < carriers; c++)
    if (beats_per_stream[p][c] != 0)
      $display("%s: path %0d carrier %0d beats %0d", name, p, c, beats_per_stream[p][c]);
    $display(
        "%s: %0d path cycles, %0d beats (nonzero %0d, in window %0d, frame start %0d), %0d mismatches (rx_atten %0d)",
        name, cycles, beats, nonzero_beats, window_beats, frame_start_beats, mismatches,
        atten_mismatches);
  endfunction
endclass
