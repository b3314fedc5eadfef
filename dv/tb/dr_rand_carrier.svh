// One carrier: rate, gain, and NCO frequency before and after a retune
class dr_rand_carrier extends dr_rand_item;
  localparam longint COMPOSITE_KHZ = 737_280;

  // One kHz of NCO frequency is 5,825.4 step codes
  localparam int unsigned FINE_CODES = 5825;

  rand bit          enable;
  rand dr_rate_e    rate;
  rand bit   [15:0] gain;
  rand bit   [15:0] retune_gain;
  rand int          freq_khz;
  rand int          retune_khz;
  rand int unsigned fine;
  rand int unsigned retune_fine;

  // Free stretch of the band left by the neighbouring carriers, before and
  // after the retune. The path sets them before it randomizes the carrier.
  int               low_khz = -250_000;
  int               high_khz = 250_000;
  int               retune_low_khz = -250_000;
  int               retune_high_khz = 250_000;

  constraint c_rate {rate inside {DR_RATE_122M88, DR_RATE_61M44, DR_RATE_30M72};}

  constraint c_fine {
    fine < FINE_CODES;
    retune_fine < FINE_CODES;
  }

  // The occupied band of the carrier stays inside the stretch
  constraint c_band {
    rate == DR_RATE_122M88 -> freq_khz >= low_khz + 50_000 && freq_khz <= high_khz - 50_000 &&
        retune_khz >= retune_low_khz + 50_000 && retune_khz <= retune_high_khz - 50_000;
    rate == DR_RATE_61M44 -> freq_khz >= low_khz + 25_000 && freq_khz <= high_khz - 25_000 &&
        retune_khz >= retune_low_khz + 25_000 && retune_khz <= retune_high_khz - 25_000;
    rate == DR_RATE_30M72 -> freq_khz >= low_khz + 10_000 && freq_khz <= high_khz - 10_000 &&
        retune_khz >= retune_low_khz + 10_000 && retune_khz <= retune_high_khz - 10_000;
  }

  function new(string name = "carrier");
    super.new(name);
  endfunction

  // Half of the occupied bandwidth (100, 50 and 20 MHz channels)
  static function int half_band_khz(dr_rate_e rate);
    case (rate)
      DR_RATE_122M88: return 50_000;
      DR_RATE_61M44:  return 25_000;
      default:        return 10_000;
    endcase
  endfunction

  static function bit [31:0] khz_to_step(int khz, int unsigned fine);
    longint scaled;
    scaled = (longint'(khz) <<< 32) / COMPOSITE_KHZ;
    return 32'(scaled + longint'(fine));
  endfunction

  function bit [31:0] step();
    return khz_to_step(freq_khz, fine);
  endfunction

  function bit [31:0] retune_step();
    return khz_to_step(retune_khz, retune_fine);
  endfunction

  virtual function string convert2string();
    if (!enable) return $sformatf("%s off", name);
    return $sformatf(
        "%s %s gain 0x%04h at %0d kHz (step 0x%08h), retune to gain 0x%04h at %0d kHz (0x%08h)",
        name, rate.name(), gain, freq_khz, step(), retune_gain, retune_khz, retune_step());
  endfunction
endclass
