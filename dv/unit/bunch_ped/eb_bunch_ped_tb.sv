// Unit test of eb_bunch_ped against a model of the correction bits and table
`include "eb_defs.vh"

// Helper functions take int channel numbers and whole words.
/* verilator lint_off UNUSEDSIGNAL */

module eb_bunch_ped_tb #(
    // an odd slice also takes a mode commit as a setup change
    parameter int SLICE = 2
);

  localparam bit PARTNER = SLICE % 2 == 1;
  localparam int OTHER_SLICE = 1;
  localparam int CHANNELS = 15;
  localparam int PHASES = 15;
  localparam int HISTORY = 256;
  localparam int ORBIT_LENGTH = 40;
  localparam int SHORT_ORBIT_LENGTH = 33;
  localparam int HOLDOFF = 127;
  localparam int RANDOM_ORBITS = 60;

  // A table answer must reach the slice port within this many cycles of the
  // request, so that the register block answers within 32 cycles.
  localparam int ACK_LIMIT = 22;

  // a y[x] whose table read may fall in a write's window can see either value
  localparam int READ_WINDOW = 60;

  // pipeline offsets of the interfaces
  localparam int OFF_ALIGN_REPORT = 21;
  localparam int OFF_PED_REPORT = 23;
  localparam int OFF_FIR_REPORT = 25;
  localparam int OFF_BOUNDARY = 50;
  localparam int OFF_CORR = 56;
  localparam int OFF_REPORT_LIMIT = 58;
  localparam int OFF_LEARN = 61;

  // The test starts an install orbit at offset 80, after the last install
  // write of the previous orbit even when a BCR cut its last crossing short
  // (offset 79 at the latest). The engine starts it at 70, and never at a
  // boundary where a BCR restarts the crossing numbers.
  localparam int OFF_INSTALL_START = 80;
  localparam int OFF_LEARN_CHANGE = 70;
  localparam int OFF_INSTALL_WRITE = 80;

  localparam logic [3:0] WORD_BUNCH = 4'd14;

  logic                      clk;
  logic                      rst_n;
  logic [     `EB_TAG_W-1:0] tag_50;
  logic [     `EB_TAG_W-1:0] tag_52;
  logic [     `EB_TAG_W-1:0] tag_60;
  logic                      align_setup_changed;
  logic [               3:0] align_setup_channel;
  logic                      ped_setup_changed;
  logic [               3:0] ped_setup_channel;
  logic                      fir_setup_changed;
  logic [               3:0] fir_setup_channel;
  logic                      learn_valid;
  logic [               3:0] learn_slice;
  logic [               3:0] learn_channel;
  logic                      install_start;
  logic [               3:0] install_slice;
  logic [               3:0] install_channel;
  logic                      install_write;
  logic [              11:0] install_crossing;
  logic [    `EB_CORR_W-1:0] install_value;
  logic                      table_req;
  logic                      table_write;
  logic [               3:0] table_slice;
  logic [               3:0] table_channel;
  logic [              11:0] table_crossing;
  logic [    `EB_CORR_W-1:0] table_wdata;
  logic [    `EB_CORR_W-1:0] table_wmask;
  logic [    `EB_CORR_W-1:0] fir_s;
  logic                      fir_t5;
  logic                      cfg_write;
  logic                      cfg_read;
  logic [`EB_CFG_ADDR_W-1:0] cfg_addr;
  logic [              31:0] cfg_wdata;
  logic [               3:0] cfg_wstrb;
  logic [              31:0] cfg_rdata;
  logic [    `EB_CORR_W-1:0] corr;
  logic                      corr_applied;
  logic                      learn_strobe;
  logic [    `EB_CORR_W-1:0] learn_s;
  logic                      learn_taint;
  logic                      gate_changed;
  logic                      install_changed;
  logic                      table_ack;
  logic [    `EB_CORR_W-1:0] table_rdata;

  eb_bunch_ped #(
      .SLICE(SLICE)
  ) u_bunch_ped (
      .clk                (clk),
      .rst_n              (rst_n),
      .tag_50             (tag_50),
      .tag_52             (tag_52),
      .tag_60             (tag_60),
      .align_setup_changed(align_setup_changed),
      .align_setup_channel(align_setup_channel),
      .ped_setup_changed  (ped_setup_changed),
      .ped_setup_channel  (ped_setup_channel),
      .fir_setup_changed  (fir_setup_changed),
      .fir_setup_channel  (fir_setup_channel),
      .learn_valid        (learn_valid),
      .learn_slice        (learn_slice),
      .learn_channel      (learn_channel),
      .install_start      (install_start),
      .install_slice      (install_slice),
      .install_channel    (install_channel),
      .install_write      (install_write),
      .install_crossing   (install_crossing),
      .install_value      (install_value),
      .table_req          (table_req),
      .table_write        (table_write),
      .table_slice        (table_slice),
      .table_channel      (table_channel),
      .table_crossing     (table_crossing),
      .table_wdata        (table_wdata),
      .table_wmask        (table_wmask),
      .fir_s              (fir_s),
      .fir_t5             (fir_t5),
      .cfg_write          (cfg_write),
      .cfg_read           (cfg_read),
      .cfg_addr           (cfg_addr),
      .cfg_wdata          (cfg_wdata),
      .cfg_wstrb          (cfg_wstrb),
      .cfg_rdata          (cfg_rdata),
      .corr               (corr),
      .corr_applied       (corr_applied),
      .learn_strobe       (learn_strobe),
      .learn_s            (learn_s),
      .learn_taint        (learn_taint),
      .gate_changed       (gate_changed),
      .install_changed    (install_changed),
      .table_ack          (table_ack),
      .table_rdata        (table_rdata)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // what happens at one boundary, set by the test before the boundary
  typedef struct {
    bit commit;
    bit renumber;
    int new_length;
    logic [14:0] align_changed;
    logic [14:0] ped_changed;
    logic [14:0] fir_changed;
    bit install;
    int install_slice;
    int install_channel;
    bit learn_change;
    bit mode_flip;
    bit learn_valid;
    int learn_slice;
    int learn_channel;
  } plan_t;

  // the install orbit a crossing belongs to
  typedef struct {
    bit valid;
    int slice;
    int channel;
  } install_orbit_t;

  // bits in force for the y of one crossing
  typedef struct {
    logic [14:0] installed;
    logic [14:0] apply;
  } bits_t;

  typedef enum int {
    TABLE_WRITE,
    TABLE_READ,
    CFG_WRITE,
    CFG_READ
  } op_kind_t;

  typedef struct {
    op_kind_t kind;
    int slice;
    int channel;
    int crossing;
    logic [12:0] wdata;
    logic [12:0] wmask;
    logic [3:0] word;
    logic [31:0] data;
    logic [3:0] strobes;
  } op_t;

  int cycle;
  int errors;
  bit in_reset;

  // tag generator and the tag chain
  logic [`EB_TAG_W-1:0] tag_history[HISTORY];
  int seq_history[HISTORY];
  int gen_phase;
  int gen_crossing;
  int gen_index;
  int gen_seq;
  bit gen_orbit_start;
  bit gen_commit;
  bit gen_renumber;
  bit gen_mode;
  int orbit_length;
  int cut_crossing;
  int cut_phase;
  plan_t next_plan;
  plan_t plan_of[int];
  int crossing_of[int];
  install_orbit_t install_of[int];
  install_orbit_t install_now;
  int last_commit_t0;
  int last_boundary_t0;

  // model of the slice
  logic [14:0] shadow_apply;
  logic [14:0] armed;
  logic [14:0] pending;
  logic [14:0] installed;
  logic [14:0] active_apply;
  logic [14:0] changed;
  bits_t bits_for[int];
  bit expect_gate[int];
  bit expect_install[int];
  int gate_pulses;
  int install_pulses;
  int model_learn_valid;
  int model_learn_slice;
  int model_learn_channel;

  // model of the table, kept across resets like the RAM
  logic [12:0] table_now[CHANNELS][4096];
  logic [12:0] table_before[CHANNELS][4096];
  int table_changed_at[CHANNELS][4096];
  bit table_known[CHANNELS][4096];
  int install_value_override[int];

  // software driver
  op_t op_queue[$];
  bit table_busy;
  op_t table_op;
  int table_req_cycle;
  bit table_no_answer;
  bit table_op_ambiguous;
  int table_gap;
  bit read_pending;
  logic [31:0] read_expect;
  int max_ack_latency;

  // learning output expectation for the next cycle
  bit learn_expect_strobe;
  logic [12:0] learn_expect_s;
  bit learn_expect_taint;

  // what the run reached
  int corr_checked;
  int corr_nonzero;
  int corr_either;
  int table_reads_checked;
  int table_writes_done;
  int cfg_reads_checked;
  int installed_by_install;
  int installed_by_command;
  int cleared_by_setup;
  int cleared_by_renumber;
  int gate_reports;
  int install_reports;
  int learn_strobes;
  int switch_checks;
  int mode_commits;
  int cleared_by_mode;

  function automatic logic [`EB_TAG_W-1:0] make_tag(int phase, int crossing, int index,
                                                    bit orbit_start, bit commit, bit renumber);
    logic [`EB_TAG_W-1:0] tag;
    tag = '0;
    tag[`EB_TAG_PHASE] = phase[3:0];
    tag[`EB_TAG_CROSSING] = crossing[11:0];
    tag[`EB_TAG_INDEX] = index[11:0];
    tag[`EB_TAG_ORBIT_START] = orbit_start;
    tag[`EB_TAG_COMMIT] = commit;
    tag[`EB_TAG_SYNC] = 1'b1;
    tag[`EB_TAG_VALID] = 1'b1;
    tag[`EB_TAG_RESTART] = renumber;
    return tag;
  endfunction

  function automatic plan_t quiet_plan();
    plan_t plan;
    plan.commit = 1'b0;
    plan.renumber = 1'b0;
    plan.new_length = 0;
    plan.align_changed = '0;
    plan.ped_changed = '0;
    plan.fir_changed = '0;
    plan.install = 1'b0;
    plan.install_slice = 0;
    plan.install_channel = 0;
    plan.learn_change = 1'b0;
    plan.mode_flip = 1'b0;
    plan.learn_valid = 1'b0;
    plan.learn_slice = 0;
    plan.learn_channel = 0;
    return plan;
  endfunction

  function automatic void error(string text);
    errors++;
    if (errors <= 40) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // tag K cycles back, zero before reset
  function automatic logic [`EB_TAG_W-1:0] tag_at(int offset);
    return tag_history[(cycle-offset)%HISTORY];
  endfunction

  function automatic int seq_at(int offset);
    return seq_history[(cycle-offset)%HISTORY];
  endfunction

  function automatic bit at_phase0(int offset);
    logic [`EB_TAG_W-1:0] tag;
    tag = tag_at(offset);
    return tag[`EB_TAG_VALID] && (tag[`EB_TAG_PHASE] == 4'd0);
  endfunction

  function automatic bit at_boundary(int offset);
    logic [`EB_TAG_W-1:0] tag;
    tag = tag_at(offset);
    return at_phase0(offset) && tag[`EB_TAG_ORBIT_START];
  endfunction

  // table model
  function automatic void table_set(int channel, int crossing, logic [12:0] value);
    table_before[channel][crossing] = table_now[channel][crossing];
    table_now[channel][crossing] = value;
    table_changed_at[channel][crossing] = cycle;
  endfunction

  // does a software write to this entry wait now
  function automatic bit software_write_waits(int channel, int crossing);
    return table_busy && !table_no_answer && table_op.kind == TABLE_WRITE &&
        table_op.channel == channel && table_op.crossing == crossing;
  endfunction

  function automatic logic [12:0] software_merge(int channel, int crossing);
    return (table_now[channel][crossing] & ~table_op.wmask) | (table_op.wdata & table_op.wmask);
  endfunction

  // tag of the coming cycle, like the timing unit
  task automatic generate_tag();
    bit cut;
    cut = cut_crossing >= 0 && gen_crossing == cut_crossing && gen_phase == cut_phase;
    if (gen_seq < 0) begin
      gen_phase = 0;
      gen_crossing = 0;
      gen_index = 0;
      gen_seq = 0;
      gen_orbit_start = 1'b1;
      gen_commit = 1'b0;
      gen_renumber = 1'b0;
      gen_mode = 1'b0;
      plan_of[0] = quiet_plan();
      install_now = '{valid: 1'b0, slice: 0, channel: 0};
      last_boundary_t0 = cycle;
    end else if (gen_phase == PHASES - 1 || cut) begin
      gen_phase = 0;
      gen_seq++;
      gen_index = (gen_index + 1) % 4096;
      if (cut || gen_crossing == orbit_length - 1) begin
        if (cut) next_plan.renumber = 1'b1;
        if (next_plan.new_length != 0) begin
          orbit_length = next_plan.new_length;
          next_plan.renumber = 1'b1;
          next_plan.commit = 1'b1;
        end
        if (next_plan.mode_flip) begin
          next_plan.commit = 1'b1;
          gen_mode = !gen_mode;
        end
        gen_crossing = 0;
        gen_orbit_start = 1'b1;
        gen_commit = next_plan.commit;
        gen_renumber = next_plan.renumber;
        plan_of[gen_seq] = next_plan;
        next_plan = quiet_plan();
        // a cut asked for crossing 0 waits for the crossing 0 of this orbit
        if (cut || cut_crossing != 0) begin
          cut_crossing = -1;
          cut_phase = -1;
        end
        install_now = '{
            valid: plan_of[gen_seq].install,
            slice: plan_of[gen_seq].install_slice,
            channel: plan_of[gen_seq].install_channel
        };
        last_boundary_t0 = cycle;
        if (gen_commit) last_commit_t0 = cycle;
      end else begin
        gen_crossing++;
        gen_orbit_start = 1'b0;
        gen_commit = 1'b0;
        gen_renumber = 1'b0;
      end
    end else begin
      gen_phase++;
    end
    crossing_of[gen_seq] = gen_crossing;
    install_of[gen_seq] = install_now;
    tag_history[cycle%HISTORY] =
        make_tag(gen_phase, gen_crossing, gen_index, gen_orbit_start, gen_commit, gen_renumber);
    tag_history[cycle%HISTORY][`EB_TAG_OVERSAMPLED] = gen_mode;
    seq_history[cycle%HISTORY] = gen_seq;
  endtask

  // the boundary decision, from the rules of the specification
  task automatic model_boundary(int seq);
    plan_t plan;
    logic [14:0] cleared;
    plan = plan_of[seq];
    cleared = changed;
    if (plan.mode_flip) mode_commits++;
    if (plan.mode_flip && PARTNER) begin
      if (installed != 0 || pending != 0) cleared_by_mode++;
      cleared = '1;
    end
    expect_gate[seq] = 1'b0;
    expect_install[seq] = 1'b0;
    if (plan.renumber) begin
      if (installed != 0) cleared_by_renumber++;
      installed = '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (cleared[c]) begin
          if (installed[c] || pending[c] || (plan.commit && armed[c])) cleared_by_setup++;
          installed[c] = 1'b0;
        end else if (pending[c]) begin
          installed[c] = 1'b1;
          installed_by_install++;
        end else if (plan.commit && armed[c]) begin
          installed[c] = 1'b1;
          installed_by_command++;
        end
      end
      expect_gate[seq] = model_learn_valid && model_learn_slice == SLICE &&
          cleared[model_learn_channel];
      expect_install[seq] = (pending & cleared) != 0;
    end
    if (plan.commit) begin
      active_apply = shadow_apply;
      armed = '0;
    end
    pending = '0;
    changed = '0;
  endtask

  // check the answer of the table port
  task automatic check_table_answer();
    if (table_ack !== 1'b1) begin
      if (table_rdata !== '0) error($sformatf("table_rdata %04h without an answer", table_rdata));
      if (table_busy && !table_no_answer && cycle - table_req_cycle > ACK_LIMIT) begin
        error($sformatf("no table answer %0d cycles after the request", cycle - table_req_cycle));
        table_busy = 1'b0;
      end
      if (table_busy && table_no_answer && cycle - table_req_cycle > ACK_LIMIT + 4)
        table_busy = 1'b0;
      return;
    end
    if (!table_busy || table_no_answer) begin
      error("table answer without a request of this slice");
      table_busy = 1'b0;
      return;
    end
    if (cycle - table_req_cycle > max_ack_latency) max_ack_latency = cycle - table_req_cycle;
    if (table_op.channel >= CHANNELS) begin
      if (table_rdata !== '0) error($sformatf("refused access answered with %04h", table_rdata));
    end else if (table_op.kind == TABLE_WRITE) begin
      int channel;
      int crossing;
      channel  = table_op.channel;
      crossing = table_op.crossing;
      if (table_rdata !== '0) error($sformatf("write answered with data %04h", table_rdata));
      table_set(channel, crossing, software_merge(channel, crossing));
      table_changed_at[channel][crossing] = table_req_cycle;
      if (table_op_ambiguous) table_known[channel][crossing] = 1'b0;
      else if (table_op.wmask == 13'h1FFF) table_known[channel][crossing] = 1'b1;
      table_writes_done++;
    end else begin
      int channel;
      int crossing;
      bit recent;
      channel  = table_op.channel;
      crossing = table_op.crossing;
      recent   = table_changed_at[channel][crossing] >= table_req_cycle - 2;
      if (table_known[channel][crossing]) begin
        if (table_rdata !== table_now[channel][crossing] &&
            !(recent && table_rdata === table_before[channel][crossing]))
          error($sformatf(
                "table read of channel %0d crossing %0d gave %04h, expected %04h",
                channel,
                crossing,
                table_rdata,
                table_now[channel][crossing]
                ));
        table_reads_checked++;
      end
    end
    table_busy = 1'b0;
  endtask

  // start a table access in this cycle
  task automatic start_table(op_t op);
    table_req = 1'b1;
    table_write = op.kind == TABLE_WRITE;
    table_slice = op.slice[3:0];
    table_channel = op.channel[3:0];
    table_crossing = op.crossing[11:0];
    table_wdata = op.wdata;
    table_wmask = op.wmask;
    table_busy = 1'b1;
    table_op = op;
    table_req_cycle = cycle;
    table_no_answer = op.slice != SLICE;
    table_op_ambiguous = 1'b0;
  endtask

  // software driver, one operation at a time with random gaps
  task automatic software_step();
    op_t op;
    bit  holdoff;
    int  since_boundary;
    if (table_busy || op_queue.size() == 0) return;
    if (table_gap > 0) begin
      table_gap--;
      return;
    end
    op = op_queue[0];
    holdoff = cycle - last_commit_t0 <= HOLDOFF + 1;
    since_boundary = cycle - last_boundary_t0;
    case (op.kind)
      TABLE_WRITE, TABLE_READ: start_table(op);
      CFG_WRITE: begin
        if (holdoff) return;
        cfg_write = 1'b1;
        cfg_addr  = {op.slice[3:0], op.channel[3:0], op.word};
        cfg_wdata = op.data;
        cfg_wstrb = op.strobes;
        if (op.slice == SLICE && op.channel < CHANNELS && op.word == WORD_BUNCH && op.strobes[0])
        begin
          shadow_apply[op.channel] = op.data[0];
          if (op.data[1]) armed[op.channel] = 1'b1;
        end
      end
      CFG_READ: begin
        // the installed bits change at offset 50 of an orbit start
        if (since_boundary >= OFF_BOUNDARY - 2 && since_boundary <= OFF_BOUNDARY + 2) return;
        cfg_read = 1'b1;
        cfg_addr = {op.slice[3:0], op.channel[3:0], op.word};
        read_pending = 1'b1;
        read_expect = '0;
        if (op.slice == SLICE && op.channel < CHANNELS && op.word == WORD_BUNCH) begin
          read_expect[0] = shadow_apply[op.channel];
          read_expect[1] = armed[op.channel];
          read_expect[8] = installed[op.channel];
        end
      end
      default: ;
    endcase
    void'(op_queue.pop_front());
    table_gap = $urandom_range(0, 3) == 0 ? $urandom_range(0, 20) : 0;
  endtask

  // hooks that play the other units and the learning engine
  task automatic drive_units();
    logic [`EB_TAG_W-1:0] tag;
    int seq;

    // setup reports after a commit
    tag = tag_at(OFF_ALIGN_REPORT);
    seq = seq_at(OFF_ALIGN_REPORT);
    if (tag[`EB_TAG_VALID] && plan_of.exists(
            seq
        ) && tag[`EB_TAG_PHASE] < CHANNELS && plan_of[seq].align_changed[tag[`EB_TAG_PHASE]]) begin
      align_setup_changed = 1'b1;
      align_setup_channel = tag[`EB_TAG_PHASE];
      changed[tag[`EB_TAG_PHASE]] = 1'b1;
    end
    tag = tag_at(OFF_PED_REPORT);
    seq = seq_at(OFF_PED_REPORT);
    if (tag[`EB_TAG_VALID] && plan_of.exists(
            seq
        ) && tag[`EB_TAG_PHASE] < CHANNELS && plan_of[seq].ped_changed[tag[`EB_TAG_PHASE]]) begin
      ped_setup_changed = 1'b1;
      ped_setup_channel = tag[`EB_TAG_PHASE];
      changed[tag[`EB_TAG_PHASE]] = 1'b1;
    end
    tag = tag_at(OFF_FIR_REPORT);
    seq = seq_at(OFF_FIR_REPORT);
    if (tag[`EB_TAG_VALID] && plan_of.exists(
            seq
        ) && tag[`EB_TAG_PHASE] < CHANNELS && plan_of[seq].fir_changed[tag[`EB_TAG_PHASE]]) begin
      fir_setup_changed = 1'b1;
      fir_setup_channel = tag[`EB_TAG_PHASE];
      changed[tag[`EB_TAG_PHASE]] = 1'b1;
    end

    // engine: install start and learning channel after its boundary decision
    if (at_boundary(OFF_INSTALL_START)) begin
      seq = seq_at(OFF_INSTALL_START);
      if (plan_of[seq].install) begin
        install_start   = 1'b1;
        install_slice   = plan_of[seq].install_slice[3:0];
        install_channel = plan_of[seq].install_channel[3:0];
        if (plan_of[seq].install_slice == SLICE) pending[plan_of[seq].install_channel] = 1'b1;
      end
    end
    if (at_boundary(OFF_LEARN_CHANGE)) begin
      seq = seq_at(OFF_LEARN_CHANGE);
      if (plan_of[seq].learn_change) begin
        learn_valid = plan_of[seq].learn_valid;
        learn_slice = plan_of[seq].learn_slice[3:0];
        learn_channel = plan_of[seq].learn_channel[3:0];
        model_learn_valid = plan_of[seq].learn_valid;
        model_learn_slice = plan_of[seq].learn_slice;
        model_learn_channel = plan_of[seq].learn_channel;
      end
    end

    // engine: one install write per crossing of an install orbit
    if (at_phase0(OFF_INSTALL_WRITE)) begin
      seq = seq_at(OFF_INSTALL_WRITE);
      if (install_of[seq].valid) begin
        int channel;
        int crossing;
        logic [12:0] value;
        channel = install_of[seq].channel;
        crossing = crossing_of[seq];
        value = install_value_override.exists(seq) ? 13'(install_value_override[seq]) :
            13'($urandom);
        install_write = 1'b1;
        install_crossing = crossing[11:0];
        install_value = value;
        if (install_of[seq].slice == SLICE) begin
          // A software write of the entry that was requested before this
          // install may land first or last, so the entry is not checked until
          // it is written again.
          if (software_write_waits(channel, crossing) && table_req_cycle != cycle)
            table_op_ambiguous = 1'b1;
          table_set(channel, crossing, value);
          table_known[channel][crossing] = 1'b1;
        end
      end
    end
  endtask

  task automatic check_outputs();
    logic [`EB_TAG_W-1:0] tag;
    int seq;

    // correction of the crossing at offset 56
    tag = tag_at(OFF_CORR);
    seq = seq_at(OFF_CORR);
    if (tag[`EB_TAG_VALID] && tag[`EB_TAG_PHASE] < CHANNELS) begin
      int channel;
      int crossing;
      logic [12:0] expected;
      bit either;
      channel  = tag[`EB_TAG_PHASE];
      crossing = tag[`EB_TAG_CROSSING];
      expected = '0;
      either   = 1'b0;
      if (!bits_for.exists(seq)) begin
        error($sformatf("no boundary decision for crossing sequence %0d", seq));
      end else if (bits_for[seq].installed[channel] && bits_for[seq].apply[channel]) begin
        expected = table_now[channel][crossing];
        either = !table_known[channel][crossing] ||
            table_changed_at[channel][crossing] > cycle - READ_WINDOW ||
            software_write_waits(channel, crossing);
      end
      if (either) begin
        if (table_known[channel][crossing] && corr !== expected &&
            corr !== table_before[channel][crossing] &&
            !(software_write_waits(
                channel, crossing
            ) && corr === software_merge(
                channel, crossing
            )))
          error($sformatf(
                "corr of channel %0d crossing %0d is %04h, expected %04h or %04h",
                channel,
                crossing,
                corr,
                expected,
                table_before[channel][crossing]
                ));
        corr_either++;
      end else if (corr !== expected) begin
        error($sformatf(
              "corr of channel %0d crossing %0d (sequence %0d) is %04h, expected %04h",
              channel,
              crossing,
              seq,
              corr,
              expected
              ));
      end
      if (bits_for.exists(
              seq
          ) && corr_applied !== (bits_for[seq].installed[channel] && bits_for[seq].apply[channel]))
        error($sformatf(
              "corr_applied %b of channel %0d crossing %0d, expected %b",
              corr_applied,
              channel,
              crossing,
              bits_for[seq].installed[channel] && bits_for[seq].apply[channel]
              ));
      corr_checked++;
      if (expected != 0) corr_nonzero++;
      if (seq > 0 && bits_for.exists(
              seq - 1
          ) && tag[`EB_TAG_ORBIT_START] &&
              (bits_for[seq].installed[channel] != bits_for[seq-1].installed[channel] ||
               bits_for[seq].apply[channel] != bits_for[seq-1].apply[channel]))
        switch_checks++;
    end else if (corr !== '0 || corr_applied !== 1'b0) begin
      error($sformatf("corr %04h, applied %b without a channel", corr, corr_applied));
    end

    // learning output
    if (learn_strobe !== learn_expect_strobe || learn_s !== learn_expect_s ||
        learn_taint !== learn_expect_taint)
      error($sformatf(
            "learning output %0b %04h %0b, expected %0b %04h %0b",
            learn_strobe,
            learn_s,
            learn_taint,
            learn_expect_strobe,
            learn_expect_s,
            learn_expect_taint
            ));
    if (learn_strobe === 1'b1) learn_strobes++;

    // reports to the engine, counted up to offset 58 of channel 0
    if (gate_changed === 1'b1) gate_pulses++;
    if (install_changed === 1'b1) install_pulses++;
    if (gate_changed === 1'bx || install_changed === 1'bx) error("unknown report");
    if (at_boundary(OFF_REPORT_LIMIT)) begin
      seq = seq_at(OFF_REPORT_LIMIT);
      if (gate_pulses != int'(expect_gate[seq]))
        error($sformatf(
              "%0d gate reports at a boundary, expected %0d", gate_pulses, expect_gate[seq]));
      if (install_pulses != int'(expect_install[seq]))
        error($sformatf(
              "%0d install reports at a boundary, expected %0d", install_pulses, expect_install[seq]
              ));
      gate_reports += gate_pulses;
      install_reports += install_pulses;
      gate_pulses = 0;
      install_pulses = 0;
    end

    // configuration read data
    if (read_pending) begin
      if (cfg_rdata !== read_expect)
        error($sformatf("cfg_rdata %08h, expected %08h", cfg_rdata, read_expect));
      cfg_reads_checked++;
    end else if (cfg_rdata !== 32'd0) begin
      error($sformatf("cfg_rdata %08h without a read", cfg_rdata));
    end
    read_pending = 1'b0;

    check_table_answer();
  endtask

  // learning output of the next cycle, from this cycle's inputs
  task automatic expect_learning();
    logic [`EB_TAG_W-1:0] tag;
    bit strobe;
    tag = tag_at(OFF_LEARN - 1);
    strobe = tag[`EB_TAG_VALID] && learn_valid && learn_slice == SLICE &&
        tag[`EB_TAG_PHASE] == learn_channel;
    learn_expect_strobe = strobe;
    learn_expect_s = strobe ? fir_s : '0;
    learn_expect_taint = strobe && fir_t5;
  endtask

  task automatic clear_strobes();
    align_setup_changed = 1'b0;
    align_setup_channel = 4'($urandom);
    ped_setup_changed = 1'b0;
    ped_setup_channel = 4'($urandom);
    fir_setup_changed = 1'b0;
    fir_setup_channel = 4'($urandom);
    install_start = 1'b0;
    install_write = 1'b0;
    install_crossing = 12'($urandom);
    install_value = 13'($urandom);
    table_req = 1'b0;
    table_write = 1'($urandom);
    table_slice = 4'($urandom);
    table_channel = 4'($urandom);
    table_crossing = 12'($urandom);
    table_wdata = 13'($urandom);
    table_wmask = 13'($urandom);
    cfg_write = 1'b0;
    cfg_read = 1'b0;
    cfg_addr = '0;
    cfg_wdata = '0;
    cfg_wstrb = '0;
  endtask

  // one cycle: check what the last edge made, then drive this cycle
  task automatic tick();
    @(negedge clk);
    cycle++;
    clear_strobes();
    fir_s  = 13'($urandom);
    fir_t5 = 1'($urandom);
    if (in_reset) begin
      tag_history[cycle%HISTORY] = '0;
      seq_history[cycle%HISTORY] = -1;
    end else begin
      generate_tag();
    end
    tag_50 = tag_at(50);
    tag_52 = tag_at(52);
    tag_60 = tag_at(60);

    if (!in_reset && at_phase0(OFF_BOUNDARY)) begin
      int seq;
      seq = seq_at(OFF_BOUNDARY);
      if (at_boundary(OFF_BOUNDARY)) model_boundary(seq);
      bits_for[seq] = '{installed: installed, apply: active_apply};
    end

    if (!in_reset) begin
      check_outputs();
      drive_units();
      software_step();
    end
    expect_learning();
  endtask

  task automatic ticks(int count);
    repeat (count) tick();
  endtask

  task automatic apply_reset(int length);
    while (table_busy || op_queue.size() != 0) tick();

    // an install write just before the reset may or may not have landed
    for (int c = 0; c < CHANNELS; c++)
      for (int x = 0; x < ORBIT_LENGTH; x++)
        if (table_changed_at[c][x] > cycle - 30) table_known[c][x] = 1'b0;
    in_reset = 1'b1;
    rst_n = 1'b0;
    ticks(length);
    rst_n = 1'b1;
    in_reset = 1'b0;
    for (int i = 0; i < HISTORY; i++) begin
      tag_history[i] = '0;
      seq_history[i] = -1;
    end
    gen_seq = -1;
    orbit_length = ORBIT_LENGTH;
    cut_crossing = -1;
    cut_phase = -1;
    next_plan = quiet_plan();
    plan_of.delete();
    bits_for.delete();
    install_of.delete();
    crossing_of.delete();
    install_value_override.delete();
    shadow_apply = '0;
    armed = '0;
    pending = '0;
    installed = '0;
    active_apply = '0;
    changed = '0;
    gate_pulses = 0;
    install_pulses = 0;
    learn_valid = 1'b0;
    learn_slice = '0;
    learn_channel = '0;
    model_learn_valid = 0;
    model_learn_slice = 0;
    model_learn_channel = 0;
    install_slice = '0;
    install_channel = '0;
    last_commit_t0 = -1000;
    learn_expect_strobe = 1'b0;
    learn_expect_s = '0;
    learn_expect_taint = 1'b0;
  endtask

  // waiting
  task automatic wait_idle();
    while (table_busy || op_queue.size() != 0) tick();
  endtask

  // until offset K of phase 0 of the next orbit start
  task automatic wait_boundary_offset(int offset);
    do tick(); while (!at_boundary(offset));
  endtask

  task automatic wait_crossing_offset(int crossing, int offset);
    logic [`EB_TAG_W-1:0] tag;
    do begin
      tick();
      tag = tag_at(offset);
    end while (!(at_phase0(
        offset
    ) && tag[`EB_TAG_CROSSING] == crossing));
  endtask

  // queue helpers
  function automatic op_t table_op_of(op_kind_t kind, int slice, int channel, int crossing,
                                      logic [12:0] wdata, logic [12:0] wmask);
    op_t op;
    op.kind = kind;
    op.slice = slice;
    op.channel = channel;
    op.crossing = crossing;
    op.wdata = wdata;
    op.wmask = wmask;
    op.word = '0;
    op.data = '0;
    op.strobes = '0;
    return op;
  endfunction

  function automatic op_t cfg_op_of(op_kind_t kind, int slice, int channel, logic [3:0] word,
                                    logic [31:0] data, logic [3:0] strobes);
    op_t op;
    op.kind = kind;
    op.slice = slice;
    op.channel = channel;
    op.crossing = 0;
    op.wdata = '0;
    op.wmask = '0;
    op.word = word;
    op.data = data;
    op.strobes = strobes;
    return op;
  endfunction

  task automatic queue_bunch_write(int channel, bit apply, bit arm);
    op_queue.push_back(cfg_op_of(CFG_WRITE, SLICE, channel, WORD_BUNCH, {30'd0, arm, apply}, 4'h1));
  endtask

  task automatic queue_bunch_reads();
    for (int c = 0; c < CHANNELS; c++)
      op_queue.push_back(cfg_op_of(CFG_READ, SLICE, c, WORD_BUNCH, '0, '0));
  endtask

  // a table access started in this very cycle, the driver being idle
  task automatic direct_table(op_kind_t kind, int channel, int crossing, logic [12:0] wdata,
                              logic [12:0] wmask);
    if (table_busy) error("directed table access while the port is busy");
    start_table(table_op_of(kind, SLICE, channel, crossing, wdata, wmask));
  endtask

  task automatic wait_table();
    while (table_busy) tick();
  endtask

  // a random plan for the next boundary
  task automatic random_plan();
    int choice;
    next_plan = quiet_plan();
    choice = $urandom_range(0, 99);
    if (choice < 35) begin
      next_plan.commit = 1'b1;
      for (int c = 0; c < CHANNELS; c++) begin
        if ($urandom_range(0, 9) == 0) next_plan.align_changed[c] = 1'b1;
        if ($urandom_range(0, 9) == 0) next_plan.ped_changed[c] = 1'b1;
        if ($urandom_range(0, 9) == 0) next_plan.fir_changed[c] = 1'b1;
      end
      if ($urandom_range(0, 3) == 0) next_plan.mode_flip = 1'b1;
    end
    if (choice >= 90) begin
      cut_crossing = $urandom_range(8, orbit_length - 2);
      cut_phase = choice >= 96 ? $urandom_range(0, PHASES - 2) : PHASES - 1;
    end
    if (choice >= 30 && choice < 34)
      next_plan.new_length = $urandom_range(0, 1) ? SHORT_ORBIT_LENGTH : ORBIT_LENGTH;
    if ($urandom_range(0, 9) < 6) begin
      next_plan.install = 1'b1;
      next_plan.install_slice = $urandom_range(0, 3) == 0 ? OTHER_SLICE : SLICE;
      next_plan.install_channel = $urandom_range(0, CHANNELS - 1);
    end
    if ($urandom_range(0, 2) == 0) begin
      next_plan.learn_change  = 1'b1;
      next_plan.learn_valid   = $urandom_range(0, 4) != 0;
      next_plan.learn_slice   = $urandom_range(0, 2) == 0 ? OTHER_SLICE : SLICE;
      next_plan.learn_channel = $urandom_range(0, CHANNELS - 1);
    end
  endtask

  // random software traffic for about one orbit
  task automatic random_traffic();
    int count;
    count = $urandom_range(4, 14);
    for (int i = 0; i < count; i++) begin
      int kind;
      int channel;
      int crossing;
      kind = $urandom_range(0, 99);
      channel = $urandom_range(0, CHANNELS - 1);
      crossing = $urandom_range(0, orbit_length - 1);
      if (kind < 30) begin
        logic [12:0] mask;
        mask = $urandom_range(0, 2) == 0 ? 13'h00FF : ($urandom_range(0, 1) ? 13'h1F00 : 13'h1FFF);
        op_queue.push_back(table_op_of(TABLE_WRITE, SLICE, channel, crossing, 13'($urandom), mask));
      end else if (kind < 60) begin
        op_queue.push_back(table_op_of(TABLE_READ, SLICE, channel, crossing, '0, '0));
      end else if (kind < 65) begin
        op_queue.push_back(table_op_of(
                           TABLE_WRITE, OTHER_SLICE, channel, crossing, 13'($urandom), 13'h1FFF));
      end else if (kind < 68) begin
        // a channel number that no slice has
        op_queue.push_back(table_op_of(
                           $urandom_range(
                               0, 1
                           ) ? TABLE_READ : TABLE_WRITE,
                           SLICE,
                           15,
                           crossing,
                           13'($urandom),
                           13'h1FFF
                           ));
      end else if (kind < 85) begin
        op_queue.push_back(cfg_op_of(
                           CFG_WRITE, SLICE, channel, WORD_BUNCH, 32'($urandom), 4'($urandom)));
      end else if (kind < 95) begin
        op_queue.push_back(cfg_op_of(CFG_READ, SLICE, channel, WORD_BUNCH, '0, '0));
      end else begin
        op_queue.push_back(cfg_op_of(
                           CFG_READ,
                           $urandom_range(
                               0, 1
                           ) ? OTHER_SLICE : SLICE,
                           $urandom_range(
                               0, 15
                           ),
                           4'($urandom_range(
                               0, 15
                           )),
                           '0,
                           '0
                           ));
      end
    end
  endtask

  task automatic fill_table();
    for (int c = 0; c < CHANNELS; c++)
      for (int x = 0; x < ORBIT_LENGTH; x++)
        op_queue.push_back(table_op_of(TABLE_WRITE, SLICE, c, x, 13'($urandom), 13'h1FFF));
    wait_idle();
  endtask

  task automatic read_whole_table();
    for (int c = 0; c < CHANNELS; c++)
      for (int x = 0; x < ORBIT_LENGTH; x++)
        op_queue.push_back(table_op_of(TABLE_READ, SLICE, c, x, '0, '0));
    wait_idle();
  endtask

  // installs from the engine and software writes to one word in one crossing
  task automatic same_crossing_writes();
    int start;
    int crossing;
    logic [12:0] install_word;
    logic [12:0] software_word;
    wait_idle();

    // install orbit of channel 3 (column 1, first slot) from the next boundary
    next_plan = quiet_plan();
    next_plan.install = 1'b1;
    next_plan.install_slice = SLICE;
    next_plan.install_channel = 3;
    wait_boundary_offset(0);

    // crossing 10: install into slot 0, software into slots 1 and 2
    crossing = 10;
    wait_crossing_offset(crossing, OFF_INSTALL_WRITE);
    if (!(install_write && install_crossing == crossing))
      error("no install write where the test expects one");
    start = cycle;
    direct_table(TABLE_WRITE, 4, crossing, 13'h0ABC, 13'h1FFF);
    wait_table();
    direct_table(TABLE_WRITE, 5, crossing, 13'h1357, 13'h1FFF);
    wait_table();
    if (cycle - start >= PHASES) error("the three writes did not fit in one crossing");

    // crossing 20: install and a software write of the same entry wait together
    crossing = 20;
    wait_crossing_offset(crossing, OFF_INSTALL_WRITE);
    software_word = 13'h0F0F;
    direct_table(TABLE_WRITE, 3, crossing, software_word, 13'h1FFF);
    wait_table();

    // crossing 21: the same with a software write of the low byte only
    crossing = 21;
    wait_crossing_offset(crossing, OFF_INSTALL_WRITE);
    install_word = install_value;
    direct_table(TABLE_WRITE, 3, crossing, 13'h00A5, 13'h00FF);
    wait_table();
    if (table_now[3][crossing] != ((install_word & 13'h1F00) | 13'h00A5))
      error("model of a partial write over an install is off");

    // crossing 22: software write first, the install one crossing later
    crossing = 22;
    wait_crossing_offset(crossing, OFF_INSTALL_WRITE - PHASES);
    direct_table(TABLE_WRITE, 3, crossing, 13'h1111, 13'h1FFF);
    wait_table();

    wait_boundary_offset(OFF_BOUNDARY + 20);
    for (int c = 3; c <= 5; c++)
      for (int x = 10; x <= 22; x++)
        op_queue.push_back(table_op_of(TABLE_READ, SLICE, c, x, '0, '0));
    wait_idle();
    if (table_now[4][10] != 13'h0ABC || table_now[5][10] != 13'h1357 ||
        table_now[3][20] != software_word)
      error("model of the same-crossing writes is off");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 11;
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    in_reset = 1'b1;
    rst_n = 1'b0;
    table_busy = 1'b0;
    table_gap = 0;
    read_pending = 1'b0;
    max_ack_latency = 0;
    for (int c = 0; c < CHANNELS; c++)
    for (int x = 0; x < 4096; x++) begin
      table_known[c][x] = 1'b0;
      table_changed_at[c][x] = -1000000;
      table_now[c][x] = '0;
      table_before[c][x] = '0;
    end
    clear_strobes();
    fir_s  = '0;
    fir_t5 = 1'b0;
    apply_reset(3);

    // after reset: nothing applied, every bit clear
    ticks(80);
    queue_bunch_reads();
    wait_idle();

    // fill the table and read it back
    fill_table();
    read_whole_table();

    // apply and installed combinations: apply on channels 0 to 9, install
    // armed on 5 to 14, a setup change of 14 at the commit
    for (int c = 0; c < CHANNELS; c++) queue_bunch_write(c, c < 10, c >= 5);
    queue_bunch_reads();
    wait_idle();
    next_plan = quiet_plan();
    next_plan.commit = 1'b1;
    next_plan.fir_changed[14] = 1'b1;
    wait_boundary_offset(OFF_BOUNDARY + 30);
    queue_bunch_reads();
    wait_idle();

    // every channel applied and installed
    for (int c = 0; c < CHANNELS; c++) queue_bunch_write(c, 1'b1, 1'b1);
    wait_idle();
    next_plan = quiet_plan();
    next_plan.commit = 1'b1;
    wait_boundary_offset(OFF_BOUNDARY + 30);

    // learning install of channel 7 while 7 is cleared by an apply-only
    // commit; channel 0 learns
    next_plan = quiet_plan();
    next_plan.commit = 1'b1;
    next_plan.ped_changed[7] = 1'b1;
    next_plan.install = 1'b1;
    next_plan.install_slice = SLICE;
    next_plan.install_channel = 7;
    next_plan.learn_change = 1'b1;
    next_plan.learn_valid = 1'b1;
    next_plan.learn_slice = SLICE;
    next_plan.learn_channel = 0;
    wait_boundary_offset(OFF_BOUNDARY + 30);
    next_plan = quiet_plan();
    wait_boundary_offset(OFF_BOUNDARY + 30);
    if (!installed[7]) error("install of channel 7 did not finish in the model");

    // a setup change of the learning channel and of the installing one
    next_plan = quiet_plan();
    next_plan.install = 1'b1;
    next_plan.install_slice = SLICE;
    next_plan.install_channel = 12;
    wait_boundary_offset(OFF_BOUNDARY + 30);
    next_plan = quiet_plan();
    next_plan.commit = 1'b1;
    next_plan.align_changed[0] = 1'b1;
    next_plan.fir_changed[12] = 1'b1;
    wait_boundary_offset(OFF_BOUNDARY + 30);

    // an armed command and a setup change of the same channel at one commit
    queue_bunch_write(3, 1'b1, 1'b1);
    queue_bunch_write(12, 1'b1, 1'b1);
    wait_idle();
    next_plan = quiet_plan();
    next_plan.commit = 1'b1;
    next_plan.ped_changed[3] = 1'b1;
    wait_boundary_offset(OFF_BOUNDARY + 30);
    queue_bunch_reads();
    wait_idle();

    // restarted crossing numbers during an install orbit clear everything and
    // report nothing
    next_plan = quiet_plan();
    next_plan.install = 1'b1;
    next_plan.install_slice = SLICE;
    next_plan.install_channel = 3;
    wait_boundary_offset(OFF_BOUNDARY + 30);
    cut_crossing = 21;
    cut_phase = PHASES - 1;
    next_plan = quiet_plan();
    wait_boundary_offset(OFF_BOUNDARY + 30);
    if (installed != 0) error("renumbering left installed bits in the model");
    queue_bunch_reads();
    wait_idle();

    // a new orbit length at a commit renumbers, so setup changes of the
    // installing and the learning channel at that commit are not reported
    next_plan = quiet_plan();
    next_plan.install = 1'b1;
    next_plan.install_slice = SLICE;
    next_plan.install_channel = 2;
    next_plan.learn_change = 1'b1;
    next_plan.learn_valid = 1'b1;
    next_plan.learn_slice = SLICE;
    next_plan.learn_channel = 2;
    wait_boundary_offset(OFF_BOUNDARY + 30);
    next_plan = quiet_plan();
    next_plan.commit = 1'b1;
    next_plan.new_length = SHORT_ORBIT_LENGTH;
    next_plan.align_changed[2] = 1'b1;
    wait_boundary_offset(OFF_BOUNDARY + 30);
    next_plan = quiet_plan();
    next_plan.new_length = ORBIT_LENGTH;
    wait_boundary_offset(OFF_BOUNDARY + 30);

    // a BCR that moves the phase cuts a crossing short
    for (int c = 0; c < CHANNELS; c++) queue_bunch_write(c, 1'b1, 1'b1);
    wait_idle();
    next_plan = quiet_plan();
    next_plan.commit = 1'b1;
    wait_boundary_offset(OFF_BOUNDARY + 30);
    op_queue.push_back(table_op_of(TABLE_WRITE, SLICE, 0, 30, 13'h0123, 13'h1FFF));
    cut_crossing = 17;
    cut_phase = 4;
    wait_boundary_offset(OFF_BOUNDARY + 30);

    // A BCR in the last phase of crossing 0 makes an orbit of one crossing.
    // Channels 12 to 14 of that crossing still take the bits decided at its
    // start, although the next decision comes before they choose.
    for (int c = 0; c < CHANNELS; c++) begin
      op_queue.push_back(table_op_of(TABLE_WRITE, SLICE, c, 0, 13'h0A00 + 13'(c), 13'h1FFF));
      queue_bunch_write(c, 1'b1, 1'b1);
    end
    wait_idle();
    next_plan = quiet_plan();
    next_plan.commit = 1'b1;
    wait_boundary_offset(OFF_BOUNDARY + 30);
    cut_crossing = 0;
    cut_phase = PHASES - 1;
    wait_boundary_offset(OFF_BOUNDARY + 30);
    wait_boundary_offset(OFF_BOUNDARY + 30);

    // install orbit of another slice writes nothing here
    for (int c = 0; c < CHANNELS; c++) queue_bunch_write(c, 1'b1, 1'b1);
    wait_idle();
    next_plan = quiet_plan();
    next_plan.commit = 1'b1;
    next_plan.install = 1'b1;
    next_plan.install_slice = OTHER_SLICE;
    next_plan.install_channel = 6;
    wait_boundary_offset(OFF_BOUNDARY + 30);
    wait_boundary_offset(OFF_BOUNDARY + 30);

    // A mode commit clears every channel of an odd slice and discards the
    // gate and the install orbit that end there. An even slice keeps them.
    for (int c = 0; c < CHANNELS; c++) queue_bunch_write(c, 1'b1, 1'b1);
    wait_idle();
    next_plan = quiet_plan();
    next_plan.commit = 1'b1;
    wait_boundary_offset(OFF_BOUNDARY + 30);
    next_plan = quiet_plan();
    next_plan.install = 1'b1;
    next_plan.install_slice = SLICE;
    next_plan.install_channel = 9;
    next_plan.learn_change = 1'b1;
    next_plan.learn_valid = 1'b1;
    next_plan.learn_slice = SLICE;
    next_plan.learn_channel = 4;
    wait_boundary_offset(OFF_BOUNDARY + 30);
    next_plan = quiet_plan();
    next_plan.mode_flip = 1'b1;
    wait_boundary_offset(OFF_BOUNDARY + 30);
    if (installed !== (PARTNER ? 15'h0000 : 15'h7FFF))
      error($sformatf("model: installed %04h after the mode commit", installed));
    queue_bunch_reads();
    wait_idle();
    for (int c = 0; c < CHANNELS; c++) queue_bunch_write(c, 1'b1, 1'b1);
    wait_idle();
    next_plan = quiet_plan();
    next_plan.mode_flip = 1'b1;
    wait_boundary_offset(OFF_BOUNDARY + 30);
    if (installed !== (PARTNER ? 15'h0000 : 15'h7FFF))
      error($sformatf("model: installed %04h after the mode commit back", installed));
    next_plan = quiet_plan();
    next_plan.commit = 1'b1;
    wait_boundary_offset(OFF_BOUNDARY + 30);

    // writes to one word from both sides in one crossing
    same_crossing_writes();

    // random orbits
    for (int orbit = 0; orbit < RANDOM_ORBITS; orbit++) begin
      random_plan();
      random_traffic();
      wait_boundary_offset(OFF_BOUNDARY + 30);
      if (orbit == RANDOM_ORBITS / 2) begin
        // a reset in the middle clears every bit, the table stays
        for (int c = 0; c < CHANNELS; c++) queue_bunch_write(c, 1'b1, 1'b1);
        next_plan = quiet_plan();
        next_plan.install = 1'b1;
        next_plan.install_slice = SLICE;
        next_plan.install_channel = 1;
        wait_boundary_offset(OFF_BOUNDARY + 30);
        ticks($urandom_range(0, 300));
        wait_idle();
        apply_reset($urandom_range(1, 4));
        ticks(80);
        queue_bunch_reads();
        wait_idle();
        wait_boundary_offset(OFF_BOUNDARY + 30);
        for (int c = 0; c < CHANNELS; c++) queue_bunch_write(c, 1'b1, 1'b1);
        next_plan = quiet_plan();
        next_plan.commit = 1'b1;
        wait_boundary_offset(OFF_BOUNDARY + 30);
      end
    end
    wait_idle();
    read_whole_table();
    ticks(100);

    if (gate_pulses != 0 || install_pulses != 0) error("reports outside a boundary");
    if (corr_nonzero < 1000 || table_reads_checked < 600 || table_writes_done < 600 ||
        cfg_reads_checked < 100 || installed_by_install < 3 || installed_by_command < 15 ||
        cleared_by_setup < 3 || cleared_by_renumber < 2 || gate_reports < 1 ||
        install_reports < 1 || learn_strobes < 100 || switch_checks < 20 || mode_commits < 4 ||
        (PARTNER && cleared_by_mode < 2))
      error("a case was not reached");
    $display("eb_bunch_ped_tb: %0d corrections checked, %0d nonzero, %0d in a write window",
             corr_checked, corr_nonzero, corr_either);
    $display("  %0d table writes, %0d table reads, %0d register reads, longest answer %0d cycles",
             table_writes_done, table_reads_checked, cfg_reads_checked, max_ack_latency);
    $display("  installed by install %0d, by command %0d; cleared by setup %0d, by renumber %0d",
             installed_by_install, installed_by_command, cleared_by_setup, cleared_by_renumber);
    $display("  %0d gate reports, %0d install reports, %0d learning strobes, %0d switch checks",
             gate_reports, install_reports, learn_strobes, switch_checks);
    $display("  slice %0d: %0d mode commits, %0d cleared installed or pending bits", SLICE,
             mode_commits, cleared_by_mode);
    if (errors != 0) $fatal(1, "FAIL eb_bunch_ped_tb: %0d errors", errors);
    $display("PASS eb_bunch_ped_tb");
    $finish;
  end

endmodule
