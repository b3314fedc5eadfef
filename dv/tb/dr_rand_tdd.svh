// TDD pattern: frame length, period, ramp length and the four windows
class dr_rand_tdd extends dr_rand_item;
  localparam int unsigned FRAME_MIN = 1024;
  localparam int unsigned RAMP_LOG2_MAX = 8;

  rand bit          [21:0] frame_length;
  rand bit          [21:0] period;
  rand int unsigned        repeats;
  rand bit          [ 3:0] ramp_log2;
  rand bit                 window_enable[DR_WINDOWS];
  rand bit          [21:0] window_start [DR_WINDOWS];
  rand bit          [21:0] window_stop  [DR_WINDOWS];

  constraint c_frame {frame_length >= FRAME_MIN;}

  // The period divides the frame, so the pattern never gets cut short
  constraint c_period {
    repeats inside {[1 : 8]};
    repeats == 1 -> period == frame_length;
    repeats == 2 -> period * 2 == frame_length;
    repeats == 3 -> period * 3 == frame_length;
    repeats == 4 -> period * 4 == frame_length;
    repeats == 5 -> period * 5 == frame_length;
    repeats == 6 -> period * 6 == frame_length;
    repeats == 7 -> period * 7 == frame_length;
    repeats == 8 -> period * 8 == frame_length;
  }

  constraint c_ramp {ramp_log2 <= RAMP_LOG2_MAX;}

  // An enabled window is never empty and holds both of its ramps, counted
  // around the end of the period when it wraps
  constraint c_windows {
    foreach (window_start[w]) {
      window_start[w] < period;
      window_stop[w] <= period;
      window_enable[w] -> window_start[w] != window_stop[w];
      window_enable[w] && window_start[w] < window_stop[w] ->
          window_stop[w] - window_start[w] >= (23'd1 << ramp_log2);
      window_enable[w] && window_start[w] > window_stop[w] ->
          period - window_start[w] + window_stop[w] >= (23'd1 << ramp_log2);
    }
  }

  function new(string name = "tdd");
    super.new(name);
  endfunction

  function bit [31:0] start_word(int w);
    return {window_enable[w], 9'd0, window_start[w]};
  endfunction

  virtual function string convert2string();
    string text;
    text = $sformatf("%s: frame %0d, period %0d, ramp_log2 %0d", name, frame_length, period,
                     ramp_log2);
    foreach (window_start[w])
      if (window_enable[w])
        text = {text, $sformatf(", window %0d from %0d to %0d", w, window_start[w], window_stop[w])};
    return text;
  endfunction
endclass
