// Strobe driver, AXI4-Lite master, stream sink with event monitor, frame monitor

class eb_strobe_driver;
  eb_knobs knobs;
  int      requested;
  int      forced;
  int      since_accept;

  function new(eb_knobs knobs);
    this.knobs = knobs;
  endfunction

  function void request(int strobes);
    requested |= strobes;
  endfunction

  // strobes for the next edge; requested ones wait for open ports, forced ones go out at once
  function int next(bit open);
    int strobes = requested | forced;
    if (!open) begin
      strobes = forced;
      forced = 0;
      since_accept = 0;
      return strobes;
    end
    requested = 0;
    forced = 0;
    since_accept++;
    if (knobs.accepts_on && since_accept >= 15 * knobs.accept_min) begin
      int spread = 15 * (knobs.accept_mean - knobs.accept_min);
      if (spread < 1 || $urandom_range(0, spread - 1) == 0) begin
        strobes |= STROBE_L1A;
        if (knobs.ecr_per_mille > 0 && $urandom_range(0, 999) < knobs.ecr_per_mille)
          strobes |= STROBE_ECR;
      end
    end
    if (strobes & STROBE_L1A) since_accept = 0;
    return strobes;
  endfunction
endclass

class eb_axil_txn;
  bit            write;
  bit     [15:0] addr;
  bit     [31:0] data;
  bit     [ 3:0] strb;
  bit     [31:0] rdata;
  bit     [ 1:0] response;
  bit     [ 1:0] expected_response;
  bit            done;
  bit            aborted;
  bit            aw_done;
  bit            w_done;
  bit            ar_done;
  bit            reported;
  bit            overlap;
  int            aw_wait;
  int            w_wait;
  longint        aw_cycle;
  longint        w_cycle;
  longint        ar_cycle;
  longint        r_valid_cycle      = -1;
  longint        b_valid_cycle      = -1;
  longint        handshake_cycle    = -1;
  longint        done_cycle;
endclass

class eb_axil_master;
  virtual eb_axil_if vif;
  eb_knobs           knobs;
  eb_scoreboard      sb;
  eb_coverage        cov;
  eb_axil_txn        writes         [$];
  eb_axil_txn        reads          [$];
  eb_axil_txn        write_now;
  eb_axil_txn        answer_wait    [$];
  eb_axil_txn        read_now;
  int                completed;
  int                table_accesses;

  localparam int TABLE_RESPONSE_LIMIT = 32;

  function new(virtual eb_axil_if vif, eb_knobs knobs, eb_scoreboard sb, eb_coverage cov);
    this.vif = vif;
    this.knobs = knobs;
    this.sb = sb;
    this.cov = cov;
  endfunction

  function eb_axil_txn post_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    eb_axil_txn t = new;
    t.write = 1;
    t.addr  = addr;
    t.data  = data;
    t.strb  = strb;
    writes.push_back(t);
    return t;
  endfunction

  function eb_axil_txn post_read(bit [15:0] addr);
    eb_axil_txn t = new;
    t.addr = addr;
    reads.push_back(t);
    return t;
  endfunction

  // A write posted with overlap starts its AW and W once the write before it has both
  // handshakes, without waiting for that write's response
  function eb_axil_txn post_write_overlapped(bit [15:0] addr, bit [31:0] data,
                                             bit [3:0] strb = 4'hF);
    eb_axil_txn t = post_write(addr, data, strb);
    t.overlap = 1;
    return t;
  endfunction

  function bit busy();
    return write_now != null || answer_wait.size() != 0 || read_now != null ||
        writes.size() != 0 || reads.size() != 0;
  endfunction

  function void sample (longint cycle, bit closed);
    eb_axil_txn answered;
    if (write_now != null) begin
      if (vif.awvalid && vif.awready) begin
        write_now.aw_done  = 1;
        write_now.aw_cycle = cycle;
      end
      if (vif.wvalid && vif.wready) begin
        write_now.w_done  = 1;
        write_now.w_cycle = cycle;
      end
      if (write_now.aw_done && write_now.w_done && !write_now.reported) begin
        write_now.reported = 1;
        write_now.handshake_cycle = cycle;
        write_now.expected_response = sb.write(write_now.addr, write_now.data, write_now.strb);
      end
    end

    // responses come in order, the oldest write first
    answered = answer_wait.size() != 0 ? answer_wait[0] : write_now;
    if (answered != null) begin
      if (vif.bvalid === 1'b1 && answered.b_valid_cycle < 0) answered.b_valid_cycle = cycle;
      if (vif.bvalid === 1'b1 && vif.bready) begin
        check_table_response(answered, answered.handshake_cycle, answered.b_valid_cycle);
        if (!answered.reported)
          sb.error($sformatf("AXI write of 0x%04x", answered.addr), "B after AW and W",
                   "B before the address and data handshakes");
        else if (vif.bresp !== answered.expected_response)
          sb.error($sformatf(
                   "AXI write of 0x%04x data %08x strb %h",
                   answered.addr,
                   answered.data,
                   answered.strb
                   ), $sformatf("BRESP %0d", answered.expected_response), $sformatf(
                   "BRESP %0d", vif.bresp));
        if (answered.reported) sb.write_answered();
        answered.response = vif.bresp;
        answered.done = 1;
        answered.done_cycle = cycle;
        cov.sample_axil(1, vif.bresp, answered.addr);
        completed++;
        if (answer_wait.size() != 0) void'(answer_wait.pop_front());
        else write_now = null;
      end
    end else if (vif.bvalid === 1'b1 && !closed) begin
      sb.error("AXI write channel idle", "BVALID low", "BVALID high");
    end

    if (read_now != null) begin
      if (vif.arvalid && vif.arready) begin
        read_now.ar_done  = 1;
        read_now.ar_cycle = cycle;
      end
      if (vif.rvalid === 1'b1 && read_now.r_valid_cycle < 0) read_now.r_valid_cycle = cycle;
      if (vif.rvalid === 1'b1 && vif.rready) begin
        check_table_response(read_now, read_now.ar_done ? read_now.ar_cycle : -1,
                             read_now.r_valid_cycle);
        if (!read_now.ar_done)
          sb.error($sformatf("AXI read of 0x%04x", read_now.addr), "R after AR",
                   "R before the address handshake");
        else sb.read(read_now.addr, read_now.ar_cycle, vif.rdata, vif.rresp);
        read_now.rdata = vif.rdata;
        read_now.response = vif.rresp;
        read_now.done = 1;
        read_now.done_cycle = cycle;
        cov.sample_axil(0, vif.rresp, read_now.addr);
        completed++;
        read_now = null;
      end
    end else if (vif.rvalid === 1'b1 && !closed) begin
      sb.error("AXI read channel idle", "RVALID low", "RVALID high");
    end
  endfunction

  // A TABLE_DATA response is due at most 32 cycles after its handshake
  function void check_table_response(eb_axil_txn t, longint handshake, longint response);
    if (t.addr[15:2] != REG_TABLE_DATA[15:2] || handshake < 0) return;
    table_accesses++;
    if (response - handshake > TABLE_RESPONSE_LIMIT)
      sb.error($sformatf("TABLE_DATA %s, handshake at %0d", t.write ? "write" : "read", handshake),
               $sformatf("response within %0d cycles", TABLE_RESPONSE_LIMIT), $sformatf(
               "response %0d cycles later", response - handshake));
  endfunction

  function void abort();
    if (write_now != null) begin
      write_now.aborted = 1;
      write_now.done = 1;
    end
    foreach (answer_wait[i]) begin
      answer_wait[i].aborted = 1;
      answer_wait[i].done = 1;
    end
    answer_wait.delete();
    if (read_now != null) begin
      read_now.aborted = 1;
      read_now.done = 1;
    end
    foreach (writes[i]) begin
      writes[i].aborted = 1;
      writes[i].done = 1;
    end
    foreach (reads[i]) begin
      reads[i].aborted = 1;
      reads[i].done = 1;
    end
    writes.delete();
    reads.delete();
    write_now = null;
    read_now  = null;
  endfunction

  function void drive(bit rst_n);
    if (!rst_n) begin
      vif.awvalid = 0;
      vif.wvalid  = 0;
      vif.arvalid = 0;
      vif.bready  = 0;
      vif.rready  = 0;
      return;
    end
    if (write_now != null && write_now.reported && !write_now.done && writes.size() != 0 &&
        writes[0].overlap) begin
      answer_wait.push_back(write_now);
      write_now = null;
    end
    if (write_now == null && writes.size() != 0) begin
      write_now = writes.pop_front();
      write_now.aw_wait = knobs.axil_stagger ? $urandom_range(0, 2) : 0;
      write_now.w_wait = knobs.axil_stagger ? $urandom_range(0, 2) : 0;
    end
    if (read_now == null && reads.size() != 0) read_now = reads.pop_front();

    vif.awvalid = 0;
    vif.wvalid  = 0;
    if (write_now != null) begin
      if (!write_now.aw_done) begin
        if (write_now.aw_wait > 0) write_now.aw_wait--;
        else vif.awvalid = 1;
      end
      if (!write_now.w_done) begin
        if (write_now.w_wait > 0) write_now.w_wait--;
        else vif.wvalid = 1;
      end
      vif.awaddr = write_now.addr;
      vif.wdata  = write_now.data;
      vif.wstrb  = write_now.strb;
    end
    vif.arvalid = read_now != null && !read_now.ar_done;
    if (read_now != null) vif.araddr = read_now.addr;
    vif.bready = $urandom_range(0, 99) < knobs.bready_per_cent;
    vif.rready = $urandom_range(0, 99) < knobs.rready_per_cent;
  endfunction
endclass

class eb_event_record;
  bit [63:0] beats[$];
  longint    first_cycle;
  longint    last_cycle;
endclass

// Assembles events from stream beats and hands every beat to the scoreboard
class eb_event_monitor;
  eb_scoreboard   sb;
  eb_coverage     cov;
  bit             keep_events;
  eb_event_record current;
  eb_event_record events          [$];
  int             event_count;
  longint         beat_count;
  longint         last_beat_cycle;

  function new(eb_scoreboard sb, eb_coverage cov);
    this.sb  = sb;
    this.cov = cov;
  endfunction

  function void reset();
    current = null;
  endfunction

  function void beat(longint cycle, bit [63:0] data, bit last, longint valid_since);
    if (current == null) begin
      current = new;
      current.first_cycle = cycle;
    end
    current.beats.push_back(data);
    beat_count++;
    last_beat_cycle = cycle;
    sb.beat(data, last, valid_since);
    if (last) begin
      current.last_cycle = cycle;
      event_count++;
      if (current.beats.size() >= 2) begin
        cov.sample_event(current.beats[1], current.beats.size());
        cov.sample_compressed(current.beats[1], eb_model_event_options(sb.model),
                              eb_model_event_ties(sb.model));
      end
      if (keep_events) events.push_back(current);
      current = null;
    end
  endfunction
endclass

// Drives TREADY and checks that a beat holds while it waits
class eb_axis_sink;
  virtual eb_axis_if        vif;
  eb_knobs                  knobs;
  eb_scoreboard             sb;
  eb_event_monitor          monitor;
  bit                       stalled;
  bit                       pending;
  longint                   valid_since;
  bit                [63:0] pending_data;
  bit                       pending_last;
  longint                   beat_count;

  function new(virtual eb_axis_if vif, eb_knobs knobs, eb_scoreboard sb, eb_event_monitor monitor);
    this.vif = vif;
    this.knobs = knobs;
    this.sb = sb;
    this.monitor = monitor;
  endfunction

  function void reset();
    pending = 0;
    monitor.reset();
  endfunction

  function void sample (longint cycle, bit closed);
    if (pending && !closed) begin
      if (vif.tvalid !== 1'b1 || vif.tdata !== pending_data || vif.tlast !== pending_last)
        sb.error("stream beat held by TREADY low", $sformatf(
                 "TVALID 1 data %016x last %0d", pending_data, pending_last), $sformatf(
                 "TVALID %b data %016x last %b", vif.tvalid, vif.tdata, vif.tlast));
    end
    if (vif.tvalid === 1'b1 && !pending) valid_since = cycle;
    if (vif.tvalid === 1'b1 && vif.tready) begin
      beat_count++;
      monitor.beat(cycle, vif.tdata, vif.tlast, valid_since);
    end
    pending = vif.tvalid === 1'b1 && !vif.tready;
    pending_data = vif.tdata;
    pending_last = vif.tlast;
  endfunction

  // TREADY keeps its pattern in reset, where it must have no effect
  function void drive();
    vif.tready = !stalled && ($urandom_range(0, 99) < knobs.tready_per_cent);
  endfunction
endclass

class eb_frame_monitor;
  virtual eb_port_if        vif;
  eb_scoreboard             sb;
  eb_coverage               cov;
  int                       tower_lanes;
  int                       jet_lanes;
  int                       object_lanes;
  int                       word_index;
  bit                [15:0] header;
  longint                   frames;
  longint                   valid_frames;
  longint                   frames_with_id;
  longint                   lane_words;

  function new(virtual eb_port_if vif, eb_scoreboard sb, eb_coverage cov, int num_slices);
    this.vif = vif;
    this.sb = sb;
    this.cov = cov;
    tower_lanes = 3 * num_slices / 4;
    jet_lanes = num_slices / 4;
    object_lanes = num_slices / 4;
  endfunction

  function void sample ();
    bit [191:0] tower;
    bit [ 63:0] jet;
    bit [ 63:0] object;
    int         sof;
    if (!eb_model_lanes(sb.model, tower, jet, sof)) return;
    void'(eb_model_object_lanes(sb.model, object));
    if (sof) begin
      word_index = 0;
      header = tower[15:0];
    end else begin
      word_index++;
    end
    if (vif.lane_sof !== 1'(sof)) begin
      sb.error($sformatf("m_lane_sof, model frame word %0d of header %04x", word_index, header),
               $sformatf("%0d", sof), $sformatf("%b", vif.lane_sof));
    end
    for (int t = 0; t < tower_lanes; t++) begin
      lane_words++;
      if (vif.tower_data[16*t+:16] !== tower[16*t+:16]) begin
        sb.error($sformatf("tower lane %0d word %0d of frame %04x", t, word_index, header),
                 $sformatf("%04x", tower[16*t+:16]), $sformatf("%04x", vif.tower_data[16*t+:16]));
      end
    end
    for (int j = 0; j < jet_lanes; j++) begin
      lane_words++;
      if (vif.jet_data[16*j+:16] !== jet[16*j+:16]) begin
        sb.error($sformatf("jet lane %0d word %0d of frame %04x", j, word_index, header), $sformatf(
                 "%04x", jet[16*j+:16]), $sformatf("%04x", vif.jet_data[16*j+:16]));
      end
    end
    for (int j = 0; j < object_lanes; j++) begin
      lane_words++;
      if (vif.object_data[16*j+:16] !== object[16*j+:16]) begin
        sb.error($sformatf("object lane %0d word %0d of frame %04x", j, word_index, header),
                 $sformatf("%04x", object[16*j+:16]), $sformatf("%04x", vif.object_data[16*j+:16]));
      end
    end
    if (sof) begin
      frames++;
      if (!header[3]) valid_frames++;
    end
    if (word_index == 13 && !header[3]) begin
      if (tower[5]) frames_with_id++;
      cov.sample_frame(header, tower[7:0]);
    end
  endfunction
endclass
