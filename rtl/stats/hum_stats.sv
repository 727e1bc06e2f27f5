// Per-queue statistics counters in RAM, pause-time counters, and their register window.
module hum_stats
  import hum_pkg::*;
  import hum_stats_pkg::*;
#(
    parameter hum_cfg_t CFG = HUM_CFG_LARGE,
    parameter type req_t = hum_pkg::stat_req_t,
    parameter type rsp_t = hum_pkg::stat_rsp_t,
    parameter type event_t = hum_pkg::rx_event_t,
    parameter type frame_t = hum_pkg::stat_frame_t
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // REGISTER WINDOW
    input  logic stat_req_valid,
    input  req_t stat_req,
    output logic stat_rsp_valid,
    output rsp_t stat_rsp,

    // EVENTS
    input logic                                    rx_ev_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input event_t                                  rx_ev,               // port and length unused
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   [CFG.hosts-1:0]                  host_frame_valid,
    input frame_t [CFG.hosts-1:0]                  host_frame,
    input logic   [CFG.ports-1:0]                  port_frame_valid,
    input frame_t [CFG.ports-1:0]                  port_frame,
    input logic                                    tx_drop_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input frame_t                                  tx_drop,             // length unused
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   [CFG.ports-1:0][CFG.classes-1:0] xoff_req,
    input logic   [CFG.ports-1:0][CFG.classes-1:0] pause_rx,
    input logic   [CFG.hosts-1:0]                  link_discard_valid,  // host link drop mode
    input logic   [CFG.hosts-1:0][    QUEUE_W-1:0] link_discard_qid,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic   [CFG.hosts-1:0][      LEN_W-1:0] link_discard_len,    // drops count packets
    /* verilator lint_on UNUSEDSIGNAL */

    // QUEUE STATE FOR PAUSE TIME
    input logic [   CFG.queues-1:0]             rx_nonempty,
    input logic [   CFG.queues-1:0]             tx_nonempty,
    input logic [CFG.functions-1:0][PORT_W-1:0] tx_func_port, // active binding

    // HOLDS FOR AN ACCESS THAT HAS WAITED
    output logic                 adm_hold,        // pulse, admission skips one decision slot
    output logic [CFG.hosts-1:0] host_hold_next,  // level from the next cycle, no new last beat
    output logic [CFG.ports-1:0] port_hold_next,
    output logic                 drop_hold        // level, TX ingress ends no frame
);

  // SOURCES
  localparam int unsigned SRC_LOSSY = 0;  // admission, lossy and watchdog drops
  localparam int unsigned SRC_LOSSLESS = 1;  // admission, lossless drops and marks
  localparam int unsigned SRC_HOST = 2;  // one per host
  localparam int unsigned SRC_PORT = SRC_HOST + CFG.hosts;  // one per port
  localparam int unsigned SRC_DROP = SRC_PORT + CFG.ports;
  localparam int unsigned SRC_LINK = SRC_DROP + 1;  // one per host, link drop mode discards
  localparam int unsigned SOURCES = SRC_LINK + CFG.hosts;
  localparam int unsigned HELD = SRC_LINK;  // sources below this one can be held

  localparam int unsigned QUEUES_PER_HOST = CFG.funcs_per_host * CFG.classes;
  localparam int unsigned CLASS_SHIFT = $clog2(CFG.classes);
  localparam int unsigned TIMERS = 2 * CFG.ports * CFG.classes;  // XOFF and pause per pair
  localparam int unsigned TIMER_W = $clog2(TIMERS);
  localparam int unsigned INDEX_W = QUEUE_W;
  localparam int unsigned HOLD_AFTER = 8;  // cycles an access waits before it holds a source
  localparam int unsigned AGE_W = $clog2(HOLD_AFTER);

  // Admission counters are split over two RAMs by event kind, because one entry
  // of all four is too wide for the fanout of its read address at 360 MHz.
  localparam stat_rmw_cfg_t RMW_ADM = '{depth: CFG.queues, lanes: 2};
  localparam stat_rmw_cfg_t RMW_HOST = '{depth: QUEUES_PER_HOST, lanes: 2};
  localparam stat_rmw_cfg_t RMW_PORT = '{depth: CFG.queues, lanes: 2};
  localparam stat_rmw_cfg_t RMW_DROP = '{depth: CFG.queues, lanes: 1};
  localparam stat_rmw_cfg_t RMW_LINK = '{depth: QUEUES_PER_HOST, lanes: 1};
  localparam stat_pause_cfg_t PAUSE_RX = '{queues: CFG.queues, classes: CFG.classes, pairs: 1};
  localparam stat_pause_cfg_t PAUSE_TX = '{
      queues: CFG.queues,
      classes: CFG.classes,
      pairs: CFG.ports
  };

  // Window offsets
  localparam int unsigned STAT_SLOT_FIRST = 8;  // 0x040 in 8-byte slots
  localparam int unsigned STAT_SLOT_LAST = 18;  // STAT[10] at 0x090
  localparam int unsigned K_RX_PACKETS = 0;
  localparam int unsigned K_ADM_FIRST = 2;
  localparam int unsigned K_TX_PACKETS = 6;
  localparam int unsigned K_WDOG = 4;
  localparam int unsigned K_TX_DROPS = 8;
  localparam int unsigned K_RX_PAUSE = 9;
  localparam int unsigned K_TX_PAUSE = 10;

  // Lanes of the admission entries
  localparam int unsigned LANE_DROP = 0;  // lossy or lossless drops
  localparam int unsigned LANE_MORE = 1;  // watchdog drops or marks

  function automatic logic [QUEUE_W-1:0] host_base(input logic [HOST_W-1:0] host);
    return QUEUE_W'(32'(host) * QUEUES_PER_HOST);
  endfunction

  // ===========================================================================
  // EVENT STAGE
  // ===========================================================================
  logic     [SOURCES-1:0] ev_valid;
  stat_op_t [SOURCES-1:0] ev_op;
  logic     [SOURCES-1:0] ev_valid_q;
  stat_op_t [SOURCES-1:0] ev_op_q;

  // A replicated frame dropped whole stands for several queues, so only the
  // global counters take it.
  logic                   adm_counted;

  assign adm_counted = rx_ev_valid && !rx_ev.whole &&
      (rx_ev.kind inside {EV_DROP_LOSSY, EV_DROP_LOSSLESS, EV_DROP_WDOG, EV_MARK});

  always_comb begin
    ev_valid = '0;
    ev_op = '0;

    ev_valid[SRC_LOSSY] = adm_counted && (rx_ev.kind inside {EV_DROP_LOSSY, EV_DROP_WDOG});
    ev_op[SRC_LOSSY].kind = STAT_OP_ADD;
    ev_op[SRC_LOSSY].addr = queue_of(CFG, rx_ev.func, rx_ev.tclass);
    ev_op[SRC_LOSSY].add[LANE_DROP] = STAT_ADD_W'(1);
    ev_op[SRC_LOSSY].add[LANE_MORE] = STAT_ADD_W'(rx_ev.kind == EV_DROP_WDOG);

    ev_valid[SRC_LOSSLESS] = adm_counted && (rx_ev.kind inside {EV_DROP_LOSSLESS, EV_MARK});
    ev_op[SRC_LOSSLESS].kind = STAT_OP_ADD;
    ev_op[SRC_LOSSLESS].addr = queue_of(CFG, rx_ev.func, rx_ev.tclass);
    ev_op[SRC_LOSSLESS].add[LANE_DROP] = STAT_ADD_W'(rx_ev.kind == EV_DROP_LOSSLESS);
    ev_op[SRC_LOSSLESS].add[LANE_MORE] = STAT_ADD_W'(rx_ev.kind == EV_MARK);

    for (int unsigned h = 0; h < CFG.hosts; h++) begin
      ev_valid[SRC_HOST+h] = host_frame_valid[h];
      ev_op[SRC_HOST+h].kind = STAT_OP_ADD;
      ev_op[SRC_HOST+h].addr = queue_of(CFG, host_frame[h].func, host_frame[h].tclass) -
          host_base(HOST_W'(h));
      ev_op[SRC_HOST+h].add[0] = STAT_ADD_W'(1);
      ev_op[SRC_HOST+h].add[1] = STAT_ADD_W'(host_frame[h].len);
    end

    for (int unsigned p = 0; p < CFG.ports; p++) begin
      ev_valid[SRC_PORT+p]     = port_frame_valid[p];
      ev_op[SRC_PORT+p].kind   = STAT_OP_ADD;
      ev_op[SRC_PORT+p].addr   = queue_of(CFG, port_frame[p].func, port_frame[p].tclass);
      ev_op[SRC_PORT+p].add[0] = STAT_ADD_W'(1);
      ev_op[SRC_PORT+p].add[1] = STAT_ADD_W'(port_frame[p].len);
    end

    ev_valid[SRC_DROP]     = tx_drop_valid;
    ev_op[SRC_DROP].kind   = STAT_OP_ADD;
    ev_op[SRC_DROP].addr   = queue_of(CFG, tx_drop.func, tx_drop.tclass);
    ev_op[SRC_DROP].add[0] = STAT_ADD_W'(1);

    for (int unsigned h = 0; h < CFG.hosts; h++) begin
      ev_valid[SRC_LINK+h]     = link_discard_valid[h];
      ev_op[SRC_LINK+h].kind   = STAT_OP_ADD;
      ev_op[SRC_LINK+h].addr   = link_discard_qid[h] - host_base(HOST_W'(h));
      ev_op[SRC_LINK+h].add[0] = STAT_ADD_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_q <= '0;
    end else begin
      ev_valid_q <= init_done ? ev_valid : '0;
    end
  end

  always_ff @(posedge clk) begin
    ev_op_q <= ev_op;
  end

  // ===========================================================================
  // PAUSE TIME COUNTERS
  // ===========================================================================
  // Flops, because every pair can count in every cycle. Entry 2i is XOFF and
  // entry 2i + 1 is pause of pair i = p * classes + c.
  logic [      TIMERS-1:0][STAT_COUNT_W-1:0] time_count;
  logic [      TIMERS-1:0]                   level;
  logic                                      time_write;
  logic [     TIMER_W-1:0]                   timer;
  logic                                      time_write_q;
  logic [     TIMER_W-1:0]                   timer_q;
  logic [  STAT_BYTES-1:0]                   write_bytes_q;
  logic [STAT_COUNT_W-1:0]                   write_data_q;
  logic [  STAT_BYTES-1:0]                   write_bytes;
  logic [STAT_COUNT_W-1:0]                   write_data;

  always_comb begin
    for (int unsigned p = 0; p < CFG.ports; p++) begin
      for (int unsigned c = 0; c < CFG.classes; c++) begin
        level[(p*CFG.classes+c)*2]   = xoff_req[p][c];
        level[(p*CFG.classes+c)*2+1] = pause_rx[p][c];
      end
    end
  end

  // A write is registered first and lands one cycle after it is accepted, to keep
  // the window decode out of the 64-bit increment.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_write_q <= 1'b0;
    end else begin
      time_write_q <= time_write;
    end
  end

  always_ff @(posedge clk) begin
    if (time_write) begin
      timer_q       <= timer;
      write_bytes_q <= write_bytes;
      write_data_q  <= write_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_count <= '0;
    end else begin
      for (int unsigned i = 0; i < TIMERS; i++) begin
        if (time_write_q && 32'(timer_q) == i) begin
          time_count[i] <= merge_bytes(time_count[i], write_data_q, write_bytes_q) +
              STAT_COUNT_W'(level[i]);
        end else begin
          time_count[i] <= time_count[i] + STAT_COUNT_W'(level[i]);
        end
      end
    end
  end

  // ===========================================================================
  // ACCESS ENGINE
  // ===========================================================================
  typedef enum logic [1:0] {
    ACC_IDLE,
    ACC_RUN,    // operations issued, results awaited
    ACC_MERGE,  // total of a counter kept in two copies ready
    ACC_PAUSE   // pause-time access in its own pipeline
  } acc_state_e;

  acc_state_e acc_state;
  logic [SOURCES-1:0] acc_pend;  // operation not yet issued
  logic [SOURCES-1:0] acc_wait;  // result not yet returned
  logic [SOURCES-1:0] acc_sources;  // every source of the counter
  logic [SOURCES-1:0] acc_extra;  // copies beyond the first
  logic [AGE_W-1:0] acc_age;  // cycles waited, modulo HOLD_AFTER
  logic acc_write;
  logic acc_split;  // counter kept in two copies
  logic acc_second;  // write of a split counter, second pass
  logic acc_tx_pause;
  stat_op_e acc_kind;
  logic [STAT_LANE_W-1:0] acc_lane;
  logic [STAT_BYTES-1:0] acc_bytes;
  logic [STAT_COUNT_W-1:0] acc_wdata;
  logic [STAT_COUNT_W-1:0] acc_value;
  logic [STAT_COUNT_W-1:0] extra_value;
  logic [STAT_COUNT_W-1:0] split_total;
  logic [STAT_WORD_W-1:0] high_latch;
  logic [INDEX_W-1:0] stat_index;
  logic [HOST_W-1:0] stat_host;
  logic [QUEUE_W-1:0] stat_local;
  logic rsp_valid_q;
  rsp_t rsp_q;
  logic [SOURCES-1:0] hold_q;
  logic [SOURCES-1:0] hold_next;

  // Operations and results of every source
  logic [SOURCES-1:0] op_valid;
  logic [SOURCES-1:0] op_take;
  stat_op_t [SOURCES-1:0] op;
  logic [SOURCES-1:0] rmw_init_done;
  logic [SOURCES-1:0] rmw_rsp_valid;
  logic [SOURCES-1:0][STAT_COUNT_W-1:0] rmw_rsp_value;

  // Pause-time pipelines, RX and TX
  logic [1:0] pause_init_done;
  logic [1:0] pause_acc_valid;
  stat_op_t pause_acc;
  logic [1:0] pause_rsp_valid;
  logic [1:0][STAT_COUNT_W-1:0] pause_rsp_value;

  // DECODE
  // Bits 1:0 of the address are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [STAT_ADDR_W-1:0] offset;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [5:0] slot;
  logic [3:0] counter;
  logic is_index;
  logic is_stat;
  logic is_pause;
  logic is_time;
  logic is_high;
  logic [PORT_W-1:0] time_port;
  logic [CLASS_W-1:0] time_class;
  logic [INDEX_W-1:0] index_new;
  logic index_bad;
  logic accept;
  logic [STAT_COUNT_W-1:0] time_value;

  assign offset = stat_req.addr;
  assign slot = offset[8:3];
  assign counter = 4'(slot - 6'(STAT_SLOT_FIRST));
  assign is_high = offset[2];
  assign is_index = (offset[8:2] == '0);
  assign is_stat = (32'(slot) >= STAT_SLOT_FIRST) && (32'(slot) <= STAT_SLOT_LAST);
  assign is_pause = is_stat && (32'(counter) >= K_RX_PAUSE);
  assign time_port = offset[7];
  assign time_class = offset[6:4];
  assign is_time = offset[8] && (32'(time_port) < CFG.ports) && (32'(time_class) < CFG.classes);
  assign timer = TIMER_W'(((32'(time_port) << CLASS_SHIFT) + 32'(time_class)) * 2 + 32'(offset[3]));
  assign time_value = time_count[timer];

  always_comb begin
    index_new = stat_index;
    if (stat_req.strobe[0]) index_new[7:0] = stat_req.wdata[7:0];
    if (stat_req.strobe[1]) index_new[11:8] = stat_req.wdata[11:8];
  end

  assign index_bad = 32'(index_new) >= CFG.queues;
  assign accept = stat_req_valid && init_done && (acc_state == ACC_IDLE) && !rsp_valid_q;

  assign write_bytes = is_high ? {stat_req.strobe, 4'd0} : {4'd0, stat_req.strobe};
  assign write_data = {stat_req.wdata, stat_req.wdata};
  assign time_write = accept && is_time && stat_req.write;

  // Pause time is read or written in the cycle of acceptance.
  always_comb begin
    pause_acc_valid = '0;
    if (accept && is_pause && !(is_high && !stat_req.write)) begin
      pause_acc_valid[32'(counter)-K_RX_PAUSE] = 1'b1;
    end
    pause_acc       = '0;
    pause_acc.kind  = stat_req.write ? STAT_OP_WRITE : STAT_OP_READ;
    pause_acc.addr  = stat_index;
    pause_acc.bytes = stat_req.write ? write_bytes : '0;
    pause_acc.wdata = write_data;
  end

  // Host and local queue of a new index, from the function's host
  logic [ HOST_W-1:0] index_host;
  logic [QUEUE_W-1:0] index_local;

  assign index_host  = func_host(CFG, queue_func(CFG, index_new));
  assign index_local = index_new - host_base(index_host);

  // Sources of a STAT[k] access, and the copies beyond the first of a counter
  // kept in two (TX on every port, watchdog drops at admission and the link).
  logic [    SOURCES-1:0] stat_sources;
  logic [    SOURCES-1:0] stat_extra;
  logic [STAT_LANE_W-1:0] stat_lane;

  always_comb begin
    stat_sources = '0;
    stat_extra   = '0;
    stat_lane    = '0;
    if (32'(counter) < K_ADM_FIRST) begin
      stat_sources[SRC_HOST+32'(stat_host)] = 1'b1;
      stat_lane = STAT_LANE_W'(32'(counter) - K_RX_PACKETS);
    end else if (32'(counter) < K_TX_PACKETS) begin
      // STAT[2] and STAT[4] are lossy, STAT[3] and STAT[5] lossless.
      stat_sources[SRC_LOSSY+32'(counter[0])] = 1'b1;
      stat_lane = STAT_LANE_W'(32'(counter) >= K_ADM_FIRST + 2);
      if (32'(counter) == K_WDOG) begin
        stat_sources[SRC_LINK+32'(stat_host)] = 1'b1;
        stat_extra[SRC_LINK+32'(stat_host)]   = 1'b1;
      end
    end else if (32'(counter) < K_TX_DROPS) begin
      stat_sources[SRC_PORT+:CFG.ports] = '1;
      stat_extra[SRC_PORT+:CFG.ports]   = '1;
      stat_extra[SRC_PORT]              = 1'b0;
      stat_lane                         = STAT_LANE_W'(32'(counter) - K_TX_PACKETS);
    end else begin
      stat_sources[SRC_DROP] = 1'b1;
    end
  end

  // RESULTS
  logic results_in;

  assign results_in = (acc_state == ACC_RUN) && (acc_pend == '0) && (acc_wait == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_state    <= ACC_IDLE;
      acc_pend     <= '0;
      acc_wait     <= '0;
      acc_sources  <= '0;
      acc_extra    <= '0;
      acc_age      <= '0;
      acc_write    <= 1'b0;
      acc_split    <= 1'b0;
      acc_second   <= 1'b0;
      acc_tx_pause <= 1'b0;
      acc_kind     <= STAT_OP_READ;
      acc_lane     <= '0;
      acc_bytes    <= '0;
      acc_wdata    <= '0;
      stat_index   <= '0;
      stat_host    <= '0;
      stat_local   <= '0;
      high_latch   <= '0;
      rsp_valid_q  <= 1'b0;
      rsp_q        <= '0;
    end else begin
      rsp_valid_q <= 1'b0;
      acc_pend    <= acc_pend & ~op_take;
      acc_wait    <= acc_wait & ~rmw_rsp_valid;
      if ((acc_pend & ~op_take) == '0) acc_age <= '0;
      else acc_age <= acc_age + AGE_W'(1);

      unique case (acc_state)
        ACC_IDLE: begin
          if (accept) begin
            acc_write    <= stat_req.write;
            acc_second   <= 1'b0;
            acc_split    <= 1'b0;
            acc_tx_pause <= 32'(counter) == K_TX_PAUSE;
            if (is_index) begin
              rsp_valid_q <= 1'b1;
              rsp_q       <= '0;
              if (!stat_req.write) begin
                rsp_q.rdata <= 32'(stat_index);
              end else if (index_bad) begin
                rsp_q.err <= 1'b1;
              end else begin
                stat_index <= index_new;
                stat_host  <= index_host;
                stat_local <= index_local;
              end
            end else if ((is_stat || is_time) && is_high && !stat_req.write) begin
              rsp_valid_q <= 1'b1;
              rsp_q       <= '{rdata: high_latch, err: 1'b0};
            end else if (is_time) begin
              rsp_valid_q <= 1'b1;
              rsp_q       <= '0;
              if (!stat_req.write) begin
                rsp_q.rdata <= time_value[STAT_WORD_W-1:0];
                high_latch  <= time_value[STAT_COUNT_W-1:STAT_WORD_W];
              end
            end else if (is_pause) begin
              acc_state <= ACC_PAUSE;
            end else if (is_stat) begin
              acc_state   <= ACC_RUN;
              acc_kind    <= stat_req.write ? STAT_OP_WRITE : STAT_OP_READ;
              acc_bytes   <= write_bytes;
              acc_wdata   <= write_data;
              acc_pend    <= stat_sources;
              acc_wait    <= stat_sources;
              acc_sources <= stat_sources;
              acc_extra   <= stat_extra;
              acc_lane    <= stat_lane;
              // A write of a split counter first reads every copy to find the total.
              if (32'(counter) inside {K_WDOG, K_TX_PACKETS, K_TX_PACKETS + 1}) begin
                acc_split <= 1'b1;
                if (stat_req.write) acc_kind <= STAT_OP_READ;
              end
            end else begin
              rsp_valid_q <= 1'b1;
              rsp_q       <= '{rdata: '0, err: 1'b1};
            end
          end
        end

        ACC_RUN: begin
          if (results_in) begin
            if (acc_split && !acc_second) begin
              acc_state <= ACC_MERGE;
            end else begin
              acc_state   <= ACC_IDLE;
              rsp_valid_q <= 1'b1;
              rsp_q       <= '0;
              if (!acc_write) begin
                rsp_q.rdata <= acc_value[STAT_WORD_W-1:0];
                high_latch  <= acc_value[STAT_COUNT_W-1:STAT_WORD_W];
              end
            end
          end
        end

        ACC_MERGE: begin
          if (!acc_write) begin
            acc_state   <= ACC_IDLE;
            rsp_valid_q <= 1'b1;
            rsp_q       <= '{rdata: split_total[STAT_WORD_W-1:0], err: 1'b0};
            high_latch  <= split_total[STAT_COUNT_W-1:STAT_WORD_W];
          end else begin
            // The first copy takes the whole new value and the others are cleared.
            acc_state  <= ACC_RUN;
            acc_second <= 1'b1;
            acc_kind   <= STAT_OP_WRITE;
            acc_wdata  <= merge_bytes(split_total, acc_wdata, acc_bytes);
            acc_bytes  <= '1;
            acc_pend   <= acc_sources;
            acc_wait   <= acc_sources;
          end
        end

        ACC_PAUSE: begin
          if (|pause_rsp_valid) begin
            acc_state   <= ACC_IDLE;
            rsp_valid_q <= 1'b1;
            rsp_q       <= '0;
            if (!acc_write) begin
              rsp_q.rdata <= pause_rsp_value[acc_tx_pause][STAT_WORD_W-1:0];
              high_latch  <= pause_rsp_value[acc_tx_pause][STAT_COUNT_W-1:STAT_WORD_W];
            end
          end
        end

        default: acc_state <= ACC_IDLE;
      endcase
    end
  end

  // Result capture
  always_ff @(posedge clk) begin
    if (accept) extra_value <= '0;
    for (int unsigned s = 0; s < SOURCES; s++) begin
      if (rmw_rsp_valid[s] && acc_wait[s]) begin
        if (acc_extra[s]) extra_value <= rmw_rsp_value[s];
        else acc_value <= rmw_rsp_value[s];
      end
    end
    if (results_in) split_total <= acc_value + extra_value;
  end

  assign stat_rsp_valid = rsp_valid_q;
  assign stat_rsp       = rsp_q;

  // ===========================================================================
  // OPERATION SLOTS AND HOLDS
  // ===========================================================================
  // An access takes a source's slot in a cycle with no event of that source.
  // Once it has waited HOLD_AFTER cycles it holds the source. Admission skips one
  // decision slot per pulse, which comes back here as an empty cycle eight cycles
  // later, so the pulse repeats only while the access still waits. The links and
  // TX ingress stop ending frames while the hold is high, which leaves an empty
  // cycle once a last beat already offered has been taken. Link discards are not
  // held.
  always_comb begin
    op_valid = '0;
    op_take  = '0;
    op       = '0;
    for (int unsigned s = 0; s < SOURCES; s++) begin
      op_take[s]  = acc_pend[s] && !ev_valid_q[s];
      op_valid[s] = ev_valid_q[s] || acc_pend[s];
      if (ev_valid_q[s]) begin
        op[s] = ev_op_q[s];
      end else begin
        op[s].kind  = acc_kind;
        op[s].addr  = ((s >= SRC_HOST && s < SRC_PORT) || s >= SRC_LINK) ? stat_local : stat_index;
        op[s].lane  = (s >= SRC_LINK) ? '0 : acc_lane;
        op[s].bytes = (acc_kind == STAT_OP_WRITE) ? acc_bytes : '0;
        op[s].wdata = (acc_second && acc_extra[s]) ? '0 : acc_wdata;
      end
    end
  end

  always_comb begin
    hold_next = acc_pend & ~op_take & {SOURCES{acc_age == AGE_W'(HOLD_AFTER - 1)}};
    for (int unsigned s = SRC_HOST; s < SOURCES; s++) begin
      if (acc_pend[s] && !op_take[s] && hold_q[s]) hold_next[s] = 1'b1;
    end
    hold_next[SOURCES-1:HELD] = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hold_q <= '0;
    else hold_q <= hold_next;
  end

  // The output links take their holds a cycle early and register them, so that
  // their link outputs come from flops only.
  assign adm_hold       = hold_q[SRC_LOSSY] || hold_q[SRC_LOSSLESS];
  assign host_hold_next = hold_next[SRC_HOST+:CFG.hosts];
  assign port_hold_next = hold_next[SRC_PORT+:CFG.ports];
  assign drop_hold      = hold_q[SRC_DROP];

  // ===========================================================================
  // COUNTER RAMS
  // ===========================================================================
  for (genvar a = SRC_LOSSY; a <= SRC_LOSSLESS; a++) begin : g_adm
    hum_stats_rmw #(
        .RMW(RMW_ADM)
    ) u_adm (
        .clk      (clk),
        .rst_n    (rst_n),
        .init_done(rmw_init_done[a]),
        .op_valid (op_valid[a]),
        .op       (op[a]),
        .rsp_valid(rmw_rsp_valid[a]),
        .rsp_value(rmw_rsp_value[a])
    );
  end

  for (genvar h = 0; h < CFG.hosts; h++) begin : g_host
    hum_stats_rmw #(
        .RMW(RMW_HOST)
    ) u_host (
        .clk      (clk),
        .rst_n    (rst_n),
        .init_done(rmw_init_done[SRC_HOST+h]),
        .op_valid (op_valid[SRC_HOST+h]),
        .op       (op[SRC_HOST+h]),
        .rsp_valid(rmw_rsp_valid[SRC_HOST+h]),
        .rsp_value(rmw_rsp_value[SRC_HOST+h])
    );
  end

  for (genvar p = 0; p < CFG.ports; p++) begin : g_port
    hum_stats_rmw #(
        .RMW(RMW_PORT)
    ) u_port (
        .clk      (clk),
        .rst_n    (rst_n),
        .init_done(rmw_init_done[SRC_PORT+p]),
        .op_valid (op_valid[SRC_PORT+p]),
        .op       (op[SRC_PORT+p]),
        .rsp_valid(rmw_rsp_valid[SRC_PORT+p]),
        .rsp_value(rmw_rsp_value[SRC_PORT+p])
    );
  end

  hum_stats_rmw #(
      .RMW(RMW_DROP)
  ) u_drop (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(rmw_init_done[SRC_DROP]),
      .op_valid (op_valid[SRC_DROP]),
      .op       (op[SRC_DROP]),
      .rsp_valid(rmw_rsp_valid[SRC_DROP]),
      .rsp_value(rmw_rsp_value[SRC_DROP])
  );

  for (genvar h = 0; h < CFG.hosts; h++) begin : g_link
    hum_stats_rmw #(
        .RMW(RMW_LINK)
    ) u_link (
        .clk      (clk),
        .rst_n    (rst_n),
        .init_done(rmw_init_done[SRC_LINK+h]),
        .op_valid (op_valid[SRC_LINK+h]),
        .op       (op[SRC_LINK+h]),
        .rsp_valid(rmw_rsp_valid[SRC_LINK+h]),
        .rsp_value(rmw_rsp_value[SRC_LINK+h])
    );
  end

  // ===========================================================================
  // PAUSE TIME PER QUEUE
  // ===========================================================================
  // RX queues follow XOFF of their class on any port, TX queues the received
  // pause of their class on the port their function is bound to.
  logic [CFG.classes-1:0] xoff_any;
  logic [CFG.functions-1:0][0:0] rx_func_pair;

  always_comb begin
    xoff_any = '0;
    for (int unsigned p = 0; p < CFG.ports; p++) xoff_any = xoff_any | xoff_req[p];
  end

  assign rx_func_pair = '0;

  hum_stats_pause #(
      .PAUSE(PAUSE_RX)
  ) u_rx_pause (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(pause_init_done[0]),
      .nonempty (rx_nonempty),
      .func_pair(rx_func_pair),
      .paused   (xoff_any),
      .acc_valid(pause_acc_valid[0]),
      .acc      (pause_acc),
      .rsp_valid(pause_rsp_valid[0]),
      .rsp_value(pause_rsp_value[0])
  );

  hum_stats_pause #(
      .PAUSE(PAUSE_TX)
  ) u_tx_pause (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(pause_init_done[1]),
      .nonempty (tx_nonempty),
      .func_pair(tx_func_port),
      .paused   (pause_rx),
      .acc_valid(pause_acc_valid[1]),
      .acc      (pause_acc),
      .rsp_valid(pause_rsp_valid[1]),
      .rsp_value(pause_rsp_value[1])
  );

  assign init_done = &rmw_init_done && &pause_init_done;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stat_req_valid && !stat_rsp_valid) |=> (stat_req_valid && $stable(
      stat_req
  )));

  a_rsp_in_request :
  assert property (@(posedge clk) disable iff (!rst_n) stat_rsp_valid |-> stat_req_valid);

  a_rsp_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) stat_rsp_valid |=> !stat_rsp_valid);

  a_result_awaited :
  assert property (@(posedge clk) disable iff (!rst_n) (rmw_rsp_valid & ~acc_wait) == '0);

  a_pend_awaited :
  assert property (@(posedge clk) disable iff (!rst_n) (acc_pend & ~acc_wait) == '0);

  a_no_event_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> !(rx_ev_valid || (|host_frame_valid) || (|port_frame_valid) || tx_drop_valid
      || (|link_discard_valid)));

  a_pause_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|pause_rsp_valid) |-> (acc_state == ACC_PAUSE && $onehot(
      pause_rsp_valid
  )));

  a_single_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rx_ev_valid && !rx_ev.whole) |-> (rx_ev.count == COPY_W'(1)));

  a_hold_for_access :
  assert property (@(posedge clk) disable iff (!rst_n) (hold_q & ~acc_wait) == '0);

  for (genvar h = 0; h < CFG.hosts; h++) begin : g_host_check
    a_host_function :
    assert property (@(posedge clk) disable iff (!rst_n) host_frame_valid[h] |-> (func_host(
        CFG, host_frame[h].func
    ) == HOST_W'(h) && 32'(host_frame[h].func) < CFG.functions &&
        32'(host_frame[h].tclass) < CFG.classes));
  end

  for (genvar h = 0; h < CFG.hosts; h++) begin : g_link_check
    a_link_queue :
    assert property (@(posedge clk) disable iff (!rst_n) link_discard_valid[h] |-> (func_host(
        CFG, queue_func(CFG, link_discard_qid[h])
    ) == HOST_W'(h) && 32'(link_discard_qid[h]) < CFG.queues));
  end

  for (genvar p = 0; p < CFG.ports; p++) begin : g_port_check
    a_port_queue :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_frame_valid[p] |-> (32'(port_frame[p].func) < CFG.functions
        && 32'(port_frame[p].tclass) < CFG.classes));
  end
`endif

endmodule
