// Pair link of the decision: an even and an odd eb_decide joined by the link
`include "eb_defs.vh"

module eb_pair_decide_tb;

  localparam int CHANNELS = `EB_CHANNELS_PER_SLICE;
  localparam int PHASES = `EB_PHASES;
  localparam int MAX_ERRORS = 20;
  localparam int RANDOM_CROSSINGS = 3000;

  // Identify every peak outside the mask in the LOW, HIGH and SAT ranges but
  // never in MID. The thresholds stay at zero, so every y is HIGH, and a
  // decision that picks another range shows.
  localparam bit [31:0] TABLE_PEAK = 32'hF0F0_00F0;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  // tag_76 fields and the inputs of both slices
  logic tag_valid;
  logic [3:0] tag_phase;
  logic tag_commit;
  logic tag_oversampled;
  logic [`EB_TAG_W-1:0] tag_76;
  logic [1:0] peak;
  logic [1:0] peak_mid;
  logic [`EB_VETO_W-1:0] veto;

  always_comb begin
    tag_76 = '0;
    tag_76[`EB_TAG_VALID] = tag_valid;
    tag_76[`EB_TAG_PHASE] = tag_phase;
    tag_76[`EB_TAG_COMMIT] = tag_commit;
    tag_76[`EB_TAG_OVERSAMPLED] = tag_oversampled;
  end

  logic [1:0] dec_id;
  logic [1:0] dec_mid;
  logic [1:0] link_cand;
  logic [1:0] link_veto_clear;

  for (genvar s = 0; s < 2; s++) begin : g_slice
    /* verilator lint_off UNUSEDSIGNAL */
    wire [31:0] cfg_rdata;
    wire dec_peak;
    wire dec_sat;
    wire dec_satpulse;
    /* verilator lint_on UNUSEDSIGNAL */

    eb_decide #(
        .SLICE(s)
    ) u_decide (
        .clk              (clk),
        .rst_n            (rst_n),
        .cfg_write        (1'b0),
        .cfg_read         (1'b0),
        .cfg_addr         ('0),
        .cfg_wdata        ('0),
        .cfg_wstrb        ('0),
        .cfg_rdata        (cfg_rdata),
        .tag_76           (tag_76),
        .peak             (peak[s]),
        .peak_mid         (peak_mid[s]),
        .peak_y           (16'd100),
        .sat_now          (1'b0),
        .sat_next         (1'b0),
        .sat_pulse        (1'b0),
        .decision_table   (TABLE_PEAK),
        .veto             (veto),
        .dec_id           (dec_id[s]),
        .dec_peak         (dec_peak),
        .dec_sat          (dec_sat),
        .dec_satpulse     (dec_satpulse),
        .dec_mid          (dec_mid[s]),
        .m_link_cand      (link_cand[s]),
        .m_link_veto_clear(link_veto_clear[s]),
        .s_link_cand      (s == 1 ? link_cand[0] : 1'b0),
        .s_link_veto_clear(s == 1 ? link_veto_clear[0] : 1'b0)
    );
  end

  // Reference model, one decision per valid cycle in the order of tag_76.
  // The link bits are expected one cycle later and the identifications two.
  int count[2][CHANNELS];
  int veto_active;
  int errors;

  typedef struct {
    bit valid;
    int channel;
    bit id[2];
    bit cand;
    bit clear;
  } expect_t;

  expect_t pipe[3];

  function automatic expect_t decide_model();
    expect_t e;
    bit cand[2];
    int veto_now;
    e.valid = tag_valid;
    e.channel = tag_phase;
    e.id = '{0, 0};
    if (!tag_valid) return e;
    veto_now = (tag_commit && tag_phase == 0) ? int'(veto) : veto_active;
    veto_active = veto_now;
    cand[0] = peak[0] && !peak_mid[0];
    e.cand = cand[0];
    e.clear = count[0][tag_phase] == 0;
    cand[1] = tag_oversampled ? (cand[0] && e.clear && !peak_mid[1]) : (peak[1] && !peak_mid[1]);
    for (int s = 0; s < 2; s++) begin
      e.id[s] = cand[s] && count[s][tag_phase] == 0;
      if (e.id[s]) count[s][tag_phase] = veto_now;
      else if (count[s][tag_phase] > 0) count[s][tag_phase]--;
    end
    return e;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR %s", what);
  endtask

  // cycle by cycle: drive, step the model, compare
  int cycle;

  task automatic step();
    expect_t e;
    e = decide_model();
    @(posedge clk);
    #0.1;
    pipe[2] = pipe[1];
    pipe[1] = pipe[0];
    pipe[0] = e;
    cycle++;
    if (pipe[0].valid) begin
      if (link_cand[0] !== pipe[0].cand || link_veto_clear[0] !== pipe[0].clear)
        fail($sformatf(
             "cycle %0d channel %0d: link cand %b clear %b, expected %b %b",
             cycle,
             pipe[0].channel,
             link_cand[0],
             link_veto_clear[0],
             pipe[0].cand,
             pipe[0].clear
             ));
    end
    for (int s = 0; s < 2; s++) begin
      if (dec_id[s] !== (pipe[1].valid && pipe[1].id[s]))
        fail($sformatf(
             "cycle %0d slice %0d channel %0d: id %b, expected %b",
             cycle,
             s,
             pipe[1].channel,
             dec_id[s],
             pipe[1].id[s]
             ));
    end
  endtask

  // One crossing of 15 channels, or fewer when a BCR cuts it short. A
  // crossing of two or more channels also checks the identifications of its
  // channel 0 against the given value, independently of the model.
  task automatic crossing(input bit oversampled, input bit commit, input bit [1:0] peaks,
                          input int ids = -1, input int channels = PHASES);
    for (int c = 0; c < channels; c++) begin
      tag_valid = 1'b1;
      tag_phase = 4'(c);
      tag_commit = commit;
      tag_oversampled = oversampled;
      peak = (c == 0) ? peaks : 2'b00;
      peak_mid = 2'b00;
      step();
      if (c == 1 && ids >= 0 && dec_id !== 2'(ids))
        fail($sformatf("cycle %0d: ids %b of channel 0, expected %b", cycle, dec_id, ids));
    end
  endtask

  // The example of the interface: VETO 3, the partner identified on its own
  // samples at B-1, the mode set from B, the primary identified at B+1. The
  // partner's counter is 2 at B+1, so the partner is not identified there.
  task automatic mode_commit_example();
    veto = 4'd3;
    crossing(1'b0, 1'b1, 2'b00, 2'b00);
    crossing(1'b0, 1'b0, 2'b00, 2'b00);
    crossing(1'b0, 1'b0, 2'b00, 2'b00);
    crossing(1'b0, 1'b0, 2'b10, 2'b10);
    crossing(1'b1, 1'b1, 2'b00, 2'b00);
    if (count[1][0] != 2) fail($sformatf("example: model partner count %0d at B+1", count[1][0]));
    crossing(1'b1, 1'b0, 2'b01, 2'b01);
    for (int k = 0; k < 4; k++) crossing(1'b1, 1'b0, 2'b00, 2'b00);
    // B+6, both counters at zero, so the partner follows the primary
    crossing(1'b1, 1'b0, 2'b01, 2'b11);
    // a partner peak of its own counts for nothing in an oversampled crossing
    crossing(1'b1, 1'b0, 2'b10, 2'b00);
    crossing(1'b1, 1'b0, 2'b00, 2'b00);
    crossing(1'b1, 1'b0, 2'b00, 2'b00);
    crossing(1'b1, 1'b0, 2'b00, 2'b00);
    crossing(1'b1, 1'b0, 2'b10, 2'b00);
  endtask

  // A first BCR in a phase-0 cycle leaves a crossing of one cycle, so
  // channel 0 is decided in two cycles in a row.
  task automatic short_crossing();
    veto = 4'd1;
    crossing(1'b1, 1'b1, 2'b00);
    crossing(1'b1, 1'b0, 2'b01, -1, 1);
    crossing(1'b1, 1'b0, 2'b01, -1, 1);
    crossing(1'b1, 1'b0, 2'b01, -1, 1);
    crossing(1'b0, 1'b0, 2'b11, -1, 1);
    crossing(1'b0, 1'b0, 2'b11, -1, 1);
    crossing(1'b1, 1'b0, 2'b01);
  endtask

  // random peaks, masks, modes, vetoes and BCRs
  task automatic random_run();
    bit mode = 1'b0;
    int length;
    for (int n = 0; n < RANDOM_CROSSINGS; n++) begin
      bit commit;
      commit = ($urandom % 8) == 0;
      if (commit) begin
        veto = 4'($urandom % 5);
        if (($urandom % 2) == 0) mode = !mode;
      end
      length = (($urandom % 20) == 0) ? 1 + ($urandom % PHASES) : PHASES;
      for (int c = 0; c < length; c++) begin
        tag_valid = 1'b1;
        tag_phase = 4'(c);
        tag_commit = commit;
        tag_oversampled = mode;
        peak = 2'($urandom);
        peak_mid = (($urandom % 6) == 0) ? 2'($urandom) : 2'b00;
        step();
      end
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    veto_active = `EB_VETO_DEFAULT;
    for (int s = 0; s < 2; s++) for (int c = 0; c < CHANNELS; c++) count[s][c] = 0;
    for (int k = 0; k < 3; k++)
    pipe[k] = '{valid: 0, channel: 0, id: '{0, 0}, cand: 0, clear: 1};
    rst_n = 1'b0;
    tag_valid = 1'b0;
    tag_phase = '0;
    tag_commit = 1'b0;
    tag_oversampled = 1'b0;
    peak = '0;
    peak_mid = '0;
    veto = `EB_VETO_DEFAULT;
    repeat (3) @(posedge clk);
    #0.1;
    rst_n = 1'b1;

    mode_commit_example();
    short_crossing();
    random_run();

    if (errors > 0) $fatal(1, "FAIL pair_decide: %0d errors", errors);
    $display("PASS pair_decide");
    $finish;
  end

endmodule
