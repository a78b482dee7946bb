// Test knobs, set by a test before or while it runs

class eb_knobs;
  int    num_slices = 4;
  int    seed = 1;
  string test_name = "smoke";
  string pulse_dir = "build/h8/pulses";

  // front end
  int    orbit_length = 64;  // crossings
  int    follow_bcr = 1;  // 0 never, 1 the first BCR after reset, 2 every BCR
  int    skew[16];
  int    pedestal = 100;
  int    noise_sigma = 256;  // 1/256 ADC counts

  // Baseline shift along bunch trains, by crossing number. Levels are in ADC counts and the
  // rates in sixteenths of the remaining step per crossing. Off by default.
  int    train_on = 0;
  int    train_start = 3;  // first crossing of the first train
  int    train_length = 10;
  int    train_gap = 6;
  int    train_peak = 30;
  int    train_floor = -4;
  int    train_rise = 5;
  int    train_decay = 4;
  int    train_scale[240];  // per cent of the pattern, per channel

  // random pulses on every channel
  int    pulse_per_mille = 0;  // chance per channel and crossing
  int    pulse_isolation = 8;  // crossings between pulses of a channel
  int    pulse_min_amplitude = 100;
  int    pulse_max_amplitude = 6000;
  int    pulse_saturated_per_mille = 0;
  int    pulse_log = 0;

  // raw codes drawn uniformly from 0 to 16383 on every channel instead of the signal
  int    random_codes = 0;

  // errors on the lanes
  int    parity_per_million = 0;

  // accepts
  int    accepts_on = 0;
  int    accept_mean = 40;  // crossings, geometric spacing
  int    accept_min = 3;
  int    ecr_per_mille = 0;  // chance that an accept comes with an ECR

  // readout stream and AXI4-Lite
  int    tready_per_cent = 100;
  int    bready_per_cent = 100;
  int    rready_per_cent = 100;
  int    axil_stagger = 1;  // AW and W may start apart

  // checks
  int    watchdog = 60000;  // cycles without progress
  int    print_limit = 40;
  int    verbose = 0;

  function new();
    foreach (train_scale[g]) train_scale[g] = 40 + (37 * g) % 121;
  endfunction

  function void from_plusargs();
    string text;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("PULSES=%s", pulse_dir));
    void'($value$plusargs("TREADY=%d", tready_per_cent));
    void'($value$plusargs("ACCEPT_MEAN=%d", accept_mean));
    void'($value$plusargs("WATCHDOG=%d", watchdog));
    void'($value$plusargs("PRINT_LIMIT=%d", print_limit));
    void'($value$plusargs("VERBOSE=%d", verbose));
  endfunction

  function void random_skews();
    foreach (skew[s]) skew[s] = $urandom_range(0, 14);
  endfunction
endclass

// Constrained traffic of the random tests, drawn once per test
class eb_traffic;
  rand int tready_per_cent;
  rand int accept_mean;
  rand int accept_min;
  rand int ecr_per_mille;
  rand int pulse_per_mille;
  rand int pulse_saturated_per_mille;
  rand int parity_per_million;
  rand int orbit_length;
  int      skew                      [16];

  constraint backpressure_c {tready_per_cent inside {[40 : 100]};}
  constraint accepts_c {
    accept_min inside {[3 : 5]};
    accept_mean inside {[8 : 40]};
    accept_mean > accept_min + 2;
  }
  constraint errors_c {
    ecr_per_mille inside {[0 : 60]};
    parity_per_million dist {
      0 := 1,
      [5 : 40] :/ 3
    };
  }
  constraint pulses_c {
    pulse_per_mille inside {[2 : 30]};
    pulse_saturated_per_mille inside {[0 : 80]};
  }
  constraint orbit_c {orbit_length inside {[40 : 96]};}

  function void post_randomize();
    foreach (skew[s]) skew[s] = $urandom_range(0, 14);
  endfunction

  function void apply(eb_knobs knobs);
    knobs.tready_per_cent = tready_per_cent;
    knobs.accept_mean = accept_mean;
    knobs.accept_min = accept_min;
    knobs.ecr_per_mille = ecr_per_mille;
    knobs.pulse_per_mille = pulse_per_mille;
    knobs.pulse_saturated_per_mille = pulse_saturated_per_mille;
    knobs.parity_per_million = parity_per_million;
  endfunction
endclass
