// Build configurations, field widths and the records passed between units.
package hum_pkg;

  // FIXED FIGURES
  localparam int unsigned DATA_W = 1024;
  localparam int unsigned KEEP_W = DATA_W / 8;
  localparam int unsigned CELL_BYTES = 128;
  localparam int unsigned CELL_SHIFT = 7;
  localparam int unsigned MIN_FRAME = 60;
  localparam int unsigned MAX_FRAME = 9216;
  localparam int unsigned MAX_FRAME_CELLS = 72;
  localparam int unsigned QUANTUM_BYTES = 2048;

  // FIELD WIDTHS
  // Records are sized for the large build. The small build uses the same records
  // and only the low bits of each index, while RAM widths follow the configuration.
  localparam int unsigned MAX_HOSTS = 4;
  localparam int unsigned MAX_PORTS = 2;
  localparam int unsigned MAX_FUNCS = 260;
  localparam int unsigned MAX_CLASSES = 8;
  localparam int unsigned MAX_QUEUES = 2080;
  localparam int unsigned HOST_W = 2;
  localparam int unsigned PORT_W = 1;
  localparam int unsigned FUNC_W = 9;
  localparam int unsigned LOCAL_W = 7;  // function within its host
  localparam int unsigned CLASS_W = 3;
  localparam int unsigned QUEUE_W = 12;
  localparam int unsigned CELL_W = 15;
  localparam int unsigned PD_W = 16;
  localparam int unsigned LEN_W = 14;
  localparam int unsigned NCELL_W = 7;  // 1 to 72 cells
  localparam int unsigned COPY_W = 9;  // copies of one frame, up to 260
  localparam int unsigned CNT_W = 16;  // cell occupancy counters and limits
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned ALPHA_W = 4;  // alpha = 2^(code - 6), code 0 to 9
  localparam int unsigned DESC_W = 16;  // RX descriptor credits per function
  localparam int unsigned PCIE_W = 16;  // PCIe posted-write credits per host, in cells
  localparam int unsigned CREDIT_W = 16;  // signed byte credit of a grant
  localparam int unsigned TURN_W = 4;  // turn numbers, more than the turns in flight per output
  localparam int unsigned TURNS = 2 ** TURN_W;
  localparam int unsigned HANDLE_W = 16;  // TX doorbell handle
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned WDOG_TICK_W = 24;
  localparam int unsigned WDOG_CNT_W = 8;
  localparam int unsigned CAP_SHIFT_W = 4;
  localparam int unsigned TOKEN_W = 18;  // signed bytes of a token bucket

  // UNIT TIMING
  localparam int unsigned CB_RD_LAT = 3;  // cell read handshake to data

  // CONFIGURATION
  typedef struct packed {
    int unsigned hosts;
    int unsigned ports;
    int unsigned funcs_per_host;  // VFs plus the PF, which is the last local
    int unsigned functions;
    int unsigned classes;
    int unsigned queues;
    int unsigned rx_cells;
    int unsigned rx_banks;
    int unsigned tx_cells;
    int unsigned tx_banks;
    int unsigned tag_w;  // WFQ finish tag and key width
    int unsigned tag_frac;  // fraction bits of a tag
    int unsigned skid_beats;  // RX ingress skid FIFO depth
    int unsigned egress_frames;  // frames in flight per output
    int unsigned default_headroom;  // cells per lossless port and priority
    int unsigned rep_entries;  // frames the replication queue holds
  } hum_cfg_t;

  localparam hum_cfg_t HUM_CFG_LARGE = '{
      hosts: 4,
      ports: 2,
      funcs_per_host: 65,
      functions: 260,
      classes: 8,
      queues: 2080,
      rx_cells: 32768,
      rx_banks: 16,
      tx_cells: 8192,
      tx_banks: 8,
      tag_w: 20,
      tag_frac: 4,
      skid_beats: 16,
      egress_frames: 16,
      default_headroom: 416,
      rep_entries: 1024
  };

  localparam hum_cfg_t HUM_CFG_SMALL = '{
      hosts: 2,
      ports: 1,
      funcs_per_host: 17,
      functions: 34,
      classes: 4,
      queues: 136,
      rx_cells: 4096,
      rx_banks: 8,
      tx_cells: 2048,
      tx_banks: 8,
      tag_w: 20,
      tag_frac: 4,
      skid_beats: 16,
      egress_frames: 16,
      default_headroom: 416,
      rep_entries: 512
  };

  // UNIT CONFIGURATIONS
  // Units built once per direction or per scheduler take one of these instead of
  // hum_cfg_t. The functions below derive them from the build.
  typedef struct packed {
    int unsigned n;  // candidates
    int unsigned key_w;
    int unsigned slices_per_stage;
  } sel_cfg_t;

  typedef struct packed {
    int unsigned cells;
    int unsigned banks;
    int unsigned outputs;
  } cb_cfg_t;

  typedef struct packed {
    int unsigned queues;
    int unsigned classes;
    int unsigned pds;  // one per cell plus one dummy per queue
    int unsigned outputs;
    int unsigned egress_frames;
  } qm_cfg_t;

  function automatic cb_cfg_t cb_cfg_rx(input hum_cfg_t cfg);
    return '{cells: cfg.rx_cells, banks: cfg.rx_banks, outputs: cfg.hosts};
  endfunction

  function automatic qm_cfg_t qm_cfg_rx(input hum_cfg_t cfg);
    return '{
        queues: cfg.queues,
        classes: cfg.classes,
        pds: cfg.rx_cells + cfg.queues,
        outputs: cfg.hosts,
        egress_frames: cfg.egress_frames
    };
  endfunction

  function automatic sel_cfg_t sel_cfg_rx(input hum_cfg_t cfg);
    return '{n: cfg.funcs_per_host, key_w: cfg.tag_w, slices_per_stage: 3};
  endfunction

  function automatic cb_cfg_t cb_cfg_tx(input hum_cfg_t cfg);
    return '{cells: cfg.tx_cells, banks: cfg.tx_banks, outputs: cfg.ports};
  endfunction

  function automatic qm_cfg_t qm_cfg_tx(input hum_cfg_t cfg);
    return '{
        queues: cfg.queues,
        classes: cfg.classes,
        pds: cfg.tx_cells + cfg.queues,
        outputs: cfg.ports,
        egress_frames: cfg.egress_frames
    };
  endfunction

  // The read engine and the output adapters serve one output per host. On TX they
  // serve one per port, so they see the build with the ports in place of the hosts.
  function automatic hum_cfg_t cfg_tx_view(input hum_cfg_t cfg);
    hum_cfg_t view;
    view = cfg;
    view.hosts = cfg.ports;
    return view;
  endfunction

  // TX port schedulers: functions inside the chosen class, then the classes of ETS
  function automatic sel_cfg_t sel_cfg_tx_func(input hum_cfg_t cfg);
    return '{n: cfg.functions, key_w: cfg.tag_w, slices_per_stage: 3};
  endfunction

  function automatic sel_cfg_t sel_cfg_tx_class(input hum_cfg_t cfg);
    return '{n: cfg.classes, key_w: cfg.tag_w, slices_per_stage: 3};
  endfunction

  // POOLS
  typedef enum logic [1:0] {
    POOL_MIN      = 2'd0,
    POOL_SHARED   = 2'd1,
    POOL_HEADROOM = 2'd2
  } pool_e;

  // GRANT END REASONS
  typedef enum logic [2:0] {
    GRANT_CREDIT    = 3'd0,  // byte credit spent
    GRANT_EMPTY     = 3'd1,  // queue ran empty
    GRANT_DESC      = 3'd2,  // descriptor budget spent
    GRANT_ABORT     = 3'd3,  // function stopped for FLR
    GRANT_WITHDRAWN = 3'd4,  // taken back before its turn sent a frame
    GRANT_PAUSED    = 3'd5   // class paused by the link partner
  } grant_end_e;

  // PACKET DESCRIPTOR
  // Function and class are implied by the queue that holds the PD.
  typedef struct packed {
    logic [CELL_W-1:0]  head;
    logic [LEN_W-1:0]   len;
    logic [PORT_W-1:0]  port;
    pool_e              pool;
    logic               hr_frame;  // frame holds a port headroom charge
    logic               lossless;  // class lossless on its port at admission
    logic               ecn;
    logic [COPY_W-1:0]  copies;  // admitted copies of the frame
  } pd_t;

  // RX INGRESS TO ADMISSION
  typedef struct packed {
    logic [MAX_FUNCS-1:0] bitmap;
    logic [PORT_W-1:0]    port;
    logic [CLASS_W-1:0]   tclass;
    logic [LEN_W-1:0]     len;
    logic [NCELL_W-1:0]   ncells;
    logic                 bad;  // descriptor error, no copy is tried
  } rx_frame_t;

  typedef struct packed {
    logic [CELL_W-1:0]  head;
    logic [NCELL_W-1:0] written;  // cells written
    logic               drop;  // error, tkeep fault, overrun or underrun
  } rx_eop_t;

  // Replication entry as written at acceptance
  typedef struct packed {
    logic [PORT_W-1:0]  port;
    logic [CLASS_W-1:0] tclass;
    logic [LEN_W-1:0]   len;
    logic [NCELL_W-1:0] ncells;
    logic [COPY_W-1:0]  copies;
  } rx_rep_rec_t;

  // QUEUE MANAGER
  typedef struct packed {
    logic [QUEUE_W-1:0] qid;
    pd_t                pd;
  } qm_enq_t;

  typedef struct packed {
    logic [TURN_W-1:0]          turn;  // scheduler turn the grant belongs to
    logic [QUEUE_W-1:0]         qid;
    logic signed [CREDIT_W-1:0] credit;  // byte credit, positive at grant start
    logic [CREDIT_W-1:0]        cap;  // bytes of its own class, no limit when zero
    logic [DESC_W-1:0]          desc;  // frames the grant may take
    logic                       cont;  // take credit and desc left by the previous grant
  } qm_grant_t;

  typedef struct packed {
    logic [TURN_W-1:0]   turn;  // copied from the grant
    logic [QUEUE_W-1:0]  qid;
    logic [CREDIT_W-1:0] bytes;
    logic [DESC_W-1:0]   frames;
    grant_end_e          reason;
  } qm_grant_done_t;

  // Dequeued PD for the read side. Flushed PDs carry discard.
  typedef struct packed {
    logic [HOST_W-1:0]  out;
    logic [QUEUE_W-1:0] qid;
    pd_t                pd;
    logic               discard;
  } qm_deq_t;

  // CELL BUFFER
  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic              sop;
  } cb_wr_t;

  typedef struct packed {
    logic [CELL_W-1:0] ptr;
    logic [HOST_W-1:0] tag;
  } cb_walk_t;

  typedef struct packed {
    logic [CELL_W-1:0] next;
    logic [HOST_W-1:0] tag;
  } cb_walk_rsp_t;

  typedef struct packed {
    logic [CELL_W-1:0] ptr;
    logic [HOST_W-1:0] tag;
    logic              last;  // last cell of the copy
    logic              free;  // return the cell once read
  } cb_rd_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [HOST_W-1:0] tag;
    logic              last;
  } cb_rd_rsp_t;

  // Ends of copies of a replicated frame. The end that completes the count frees
  // the chain through the reclaim walker. Admission reports the copies it refused
  // in one end, so count can be more than one.
  typedef struct packed {
    logic [CELL_W-1:0]  head;
    logic [NCELL_W-1:0] ncells;
    logic [COPY_W-1:0]  copies;
    logic [COPY_W-1:0]  count;
    logic               hr;    // the frame holds a port headroom charge
    logic               held;  // a discard whose charge waits for its chain to be freed
  } cb_copy_t;

  typedef struct packed {
    logic [CELL_W-1:0]  head;
    logic [NCELL_W-1:0] ncells;
  } cb_chain_t;

  // ACCOUNTING
  typedef struct packed {
    logic [FUNC_W-1:0]  func;
    logic [CLASS_W-1:0] tclass;
    logic [PORT_W-1:0]  port;
    pool_e              pool;
    logic [NCELL_W-1:0] ncells;
  } acct_copy_t;

  typedef struct packed {
    logic [PORT_W-1:0]  port;
    logic [CLASS_W-1:0] tclass;
    logic [NCELL_W-1:0] ncells;
    logic               rep;     // replicated headroom charge, held by admission
  } acct_hr_t;

  // RX EGRESS
  typedef struct packed {
    logic [FUNC_W-1:0]  func;
    logic [CLASS_W-1:0] tclass;
    logic [LEN_W-1:0]   len;
    logic               ecn;
  } rx_side_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    rx_side_t          side;
  } rx_beat_t;

  // RX EVENTS FOR COUNTERS
  typedef enum logic [2:0] {
    EV_ADMIT         = 3'd0,
    EV_DROP_LOSSY    = 3'd1,
    EV_DROP_LOSSLESS = 3'd2,
    EV_MARK          = 3'd3,
    EV_ERROR         = 3'd4,
    EV_DELIVER       = 3'd5,
    EV_DROP_WDOG     = 3'd6   // lossy drop in watchdog drop mode
  } rx_event_e;

  // An event stands for count copies of one frame, so a replicated frame dropped
  // whole is one event.
  typedef struct packed {
    logic               whole;  // replicated frame dropped whole, no single queue
    logic [COPY_W-1:0]  count;
    rx_event_e          kind;
    logic [FUNC_W-1:0]  func;
    logic [CLASS_W-1:0] tclass;
    logic [PORT_W-1:0]  port;
    logic [LEN_W-1:0]   len;
  } rx_event_t;

  // ACTIVE RX CONFIGURATION FROM THE REGISTERS
  typedef struct packed {
    logic [MAX_FUNCS-1:0]                         func_enable;
    logic [MAX_FUNCS-1:0][WEIGHT_W-1:0]           func_weight;
    logic [MAX_FUNCS-1:0][CNT_W-1:0]              func_min;
    logic [MAX_FUNCS-1:0][ALPHA_W-1:0]            func_alpha;
    logic [CNT_W-1:0]                             shared_size;
    logic [MAX_HOSTS-1:0][CNT_W-1:0]              host_quota;
    logic [MAX_PORTS-1:0][MAX_CLASSES-1:0]        lossless;
    logic [MAX_PORTS-1:0][MAX_CLASSES-1:0][CNT_W-1:0] headroom;
    logic [MAX_PORTS-1:0][MAX_CLASSES-1:0][CNT_W-1:0] xoff_thr;
    logic [MAX_PORTS-1:0][MAX_CLASSES-1:0][CNT_W-1:0] xon_thr;
    logic [MAX_CLASSES-1:0]                       ecn_enable;
    logic [MAX_CLASSES-1:0][CNT_W-1:0]            ecn_thr;  // queue depth in cells
    logic [MAX_CLASSES-1:0]                       class_strict;
    logic [MAX_CLASSES-1:0][WEIGHT_W-1:0]         class_weight;
    logic [WDOG_TICK_W-1:0]                       wdog_tick;  // cycles
    logic [WDOG_CNT_W-1:0]                        wdog_limit;  // stalled ticks, zero for off
    logic [WDOG_CNT_W-1:0]                        wdog_recovery;  // ticks in drop mode
    logic [CNT_W-1:0]                             rep_lossy;  // entries past which lossy frames drop
    logic [CNT_W-1:0]                             rep_xoff;  // entries from which lossless XOFF rises
    logic [CNT_W-1:0]                             rep_cells;  // cells the queue may hold
  } rx_cfg_t;

  // ACTIVE TX CONFIGURATION FROM THE REGISTERS
  typedef struct packed {
    logic [MAX_FUNCS-1:0][PORT_W-1:0]                 func_port;
    logic [MAX_FUNCS-1:0][WEIGHT_W-1:0]               func_weight;
    logic [MAX_FUNCS-1:0][CNT_W-1:0]                  func_quota;  // cells
    logic [MAX_FUNCS-1:0][CNT_W-1:0]                  func_rate;  // bytes per refill, zero for no limit
    logic [MAX_FUNCS-1:0][CNT_W-1:0]                  func_burst;  // bytes
    logic [MAX_CLASSES-1:0][WEIGHT_W-1:0]             class_weight;
    logic [MAX_CLASSES-1:0]                           class_strict;
    logic [MAX_CLASSES-1:0][CAP_SHIFT_W-1:0]          cap_shift;
    logic [MAX_PORTS-1:0][MAX_CLASSES-1:0][CNT_W-1:0] pc_cap;  // cells
    logic [CNT_W-1:0]                                 token_period;  // cycles
  } tx_cfg_t;

  // TX DOORBELLS AND FETCHES
  typedef struct packed {
    logic [FUNC_W-1:0]   func;
    logic [CLASS_W-1:0]  tclass;
    logic [LEN_W-1:0]    len;
    logic [HANDLE_W-1:0] handle;
  } tx_db_t;

  // One per issued fetch, in fetch order, from the fetch scheduler to TX ingress.
  typedef struct packed {
    logic [FUNC_W-1:0]   func;
    logic [CLASS_W-1:0]  tclass;
    logic [PORT_W-1:0]   port;
    logic [LEN_W-1:0]    len;
    logic [HANDLE_W-1:0] handle;
  } tx_fetch_t;

  // STATISTICS WINDOW
  // The register block forwards accesses in 0x0600 to 0x07FF to the statistics unit.
  localparam int unsigned STAT_BASE = 32'h0000_0600;
  localparam int unsigned STAT_ADDR_W = 9;  // byte offset inside the window

  typedef struct packed {
    logic                   write;
    logic [STAT_ADDR_W-1:0] addr;
    logic [31:0]            wdata;
    logic [3:0]             strobe;
  } stat_req_t;

  typedef struct packed {
    logic [31:0] rdata;
    logic        err;
  } stat_rsp_t;

  // A frame that left on a host link or port, or a fetched frame that was dropped.
  typedef struct packed {
    logic [FUNC_W-1:0]  func;
    logic [CLASS_W-1:0] tclass;
    logic [LEN_W-1:0]   len;
  } stat_frame_t;

  // HELPERS
  function automatic logic [NCELL_W-1:0] cells_of_len(input logic [LEN_W-1:0] len);
    logic [LEN_W:0] rounded;
    rounded = {1'b0, len} + (LEN_W + 1)'(CELL_BYTES - 1);
    return NCELL_W'(rounded >> CELL_SHIFT);
  endfunction

  // Host of a function by comparison, because functions per host is not a power of two.
  function automatic logic [HOST_W-1:0] func_host(input hum_cfg_t cfg,
                                                  input logic [FUNC_W-1:0] func);
    logic [HOST_W-1:0] host;
    host = '0;
    for (int unsigned h = 1; h < cfg.hosts; h++) begin
      if (func >= FUNC_W'(h * cfg.funcs_per_host)) host = HOST_W'(h);
    end
    return host;
  endfunction

  function automatic logic [QUEUE_W-1:0] queue_of(input hum_cfg_t cfg,
                                                  input logic [FUNC_W-1:0] func,
                                                  input logic [CLASS_W-1:0] tclass);
    return QUEUE_W'(func) * QUEUE_W'(cfg.classes) + QUEUE_W'(tclass);
  endfunction

  // Classes per function is a power of two in both builds, so these are bit selects.
  function automatic logic [FUNC_W-1:0] queue_func(input hum_cfg_t cfg,
                                                   input logic [QUEUE_W-1:0] qid);
    return FUNC_W'(qid >> $clog2(cfg.classes));
  endfunction

  function automatic logic [CLASS_W-1:0] queue_class(input hum_cfg_t cfg,
                                                     input logic [QUEUE_W-1:0] qid);
    return CLASS_W'(qid & QUEUE_W'(cfg.classes - 1));
  endfunction

  // alpha * free as a shift: code 6 is alpha = 1
  function automatic logic [CNT_W+3:0] alpha_scale(input logic [ALPHA_W-1:0] code,
                                                   input logic [CNT_W-1:0] free);
    logic [CNT_W+3:0] wide;
    wide = {4'd0, free};
    if (code >= 4'd6) return wide << (code - 4'd6);
    return wide >> (4'd6 - code);
  endfunction

endpackage
