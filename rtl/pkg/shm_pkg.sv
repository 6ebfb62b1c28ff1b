// =============================================================================
// shm_pkg.sv
// Build configuration, widths and interface structs
// =============================================================================

package shm_pkg;

  // ===========================================================================
  // Build configuration
  // ===========================================================================

  typedef struct packed {
    int unsigned num_engines;
    int unsigned fg_per_path;
    int unsigned num_paths;
    int unsigned dec_n_log_max;
    int unsigned enc_n_log_max;
    int unsigned e_max;
    int unsigned read_bursts;
    int unsigned write_bursts;
    int unsigned reorder_depth;
    int unsigned ring_jobs;
    int unsigned llr_buffers;
    int unsigned cons_entries;
  } shm_cfg_t;

  localparam shm_cfg_t SHM_CFG_LARGE = '{
      num_engines:   2,
      fg_per_path:   32,
      num_paths:     8,
      dec_n_log_max: 9,
      enc_n_log_max: 10,
      e_max:         8192,
      read_bursts:   8,
      write_bursts:  8,
      reorder_depth: 32,
      ring_jobs:     4,
      llr_buffers:   7,
      cons_entries:  8
  };

  localparam shm_cfg_t SHM_CFG_SMALL = '{
      num_engines:   1,
      fg_per_path:   8,
      num_paths:     8,
      dec_n_log_max: 9,
      enc_n_log_max: 10,
      e_max:         8192,
      read_bursts:   8,
      write_bursts:  8,
      reorder_depth: 32,
      ring_jobs:     4,
      llr_buffers:   3,
      cons_entries:  4
  };

  // ===========================================================================
  // Widths and limits
  // ===========================================================================

  localparam int unsigned SHM_MAX_ENGINES = 2;
  localparam int unsigned SHM_ENG_W       = 1;
  localparam int unsigned SHM_SLOTS       = 2;
  localparam int unsigned SHM_ENTRY_W     = 3;    // construction store entry, up to 8
  localparam int unsigned SHM_PATHS       = 8;

  localparam int unsigned SHM_ADDR_W      = 32;
  localparam int unsigned SHM_E_W         = 14;   // 0 to 8,192
  localparam int unsigned SHM_E_MAX       = 8192;
  localparam int unsigned SHM_N_LOG_W     = 4;
  localparam int unsigned SHM_DEC_N_MAX   = 512;
  localparam int unsigned SHM_ENC_N_MAX   = 1024;
  localparam int unsigned SHM_DEC_K_W     = 8;    // K up to 164
  localparam int unsigned SHM_ENC_K_W     = 11;   // K up to 1,023 per block
  localparam int unsigned SHM_A_W         = 8;    // DCI payload up to 140
  localparam int unsigned SHM_A_MAX       = 140;
  localparam int unsigned SHM_A_MIN_PAD   = 12;
  localparam int unsigned SHM_CRC_W       = 24;
  localparam int unsigned SHM_RNTIS       = 4;
  localparam int unsigned SHM_RNTI_W      = 16;
  localparam int unsigned SHM_DCI_SIZES   = 4;
  localparam int unsigned SHM_CANDS_MAX   = 64;

  localparam int unsigned SHM_LLR_IN_W    = 6;
  localparam int unsigned SHM_LLR_W       = 8;
  localparam int unsigned SHM_LLR_MAX     = 127;
  localparam int unsigned SHM_PM_W        = 16;   // path metric, saturates at 65,535
  localparam int unsigned SHM_PEN_W       = 11;   // penalty of one node value, up to 16 x 127
  localparam int unsigned SHM_CYC_W       = 16;

  localparam int unsigned SHM_ROW_LLRS    = 16;   // LLRs and roles per slot row
  localparam int unsigned SHM_NODE_LOG    = 4;    // largest special node, 16 leaves
  localparam int unsigned SHM_ROW_NODES   = 15;   // nodes of 2 to 16 leaves in one role row
  localparam int unsigned SHM_LLR_ROWS    = SHM_DEC_N_MAX / SHM_ROW_LLRS;
  localparam int unsigned SHM_ROW_W       = 6;    // up to 64 rows (encode N of 1,024)
  localparam int unsigned SHM_ILV_MAX     = 164;

  localparam int unsigned SHM_CELL_W      = 10;   // PBCH cell identity, 0 to 1,007
  localparam int unsigned SHM_CELL_MAX    = 1007;
  localparam int unsigned SHM_PBCH_E      = 864;
  localparam int unsigned SHM_PBCH_A      = 32;
  localparam int unsigned SHM_PBCH_K      = 56;
  localparam int unsigned SHM_PBCH_BYTES  = 16;

  localparam int unsigned SHM_UCI_A_W     = 11;   // UCI payload, 12 to 1,706
  localparam int unsigned SHM_UCI_A_MIN   = 12;
  localparam int unsigned SHM_UCI_A_MAX   = 1706;
  localparam int unsigned SHM_ENC_WORD_W  = 32;   // encoder datapath width

  localparam int unsigned SHM_WIN_DEPTH   = 32;   // deepest reorder window of a build
  localparam int unsigned SHM_WIN_W       = 5;

  localparam int unsigned SHM_RINGS       = 4;
  localparam int unsigned SHM_RING_W      = 2;
  localparam int unsigned SHM_RING_JOBS   = 4;
  localparam int unsigned SHM_RJOB_W      = 2;
  localparam int unsigned SHM_DIDX_W      = 16;
  localparam int unsigned SHM_DESC_BYTES  = 64;
  localparam int unsigned SHM_CAND_BYTES  = 16;
  localparam int unsigned SHM_HIT_BYTES   = 32;
  localparam int unsigned SHM_CPL_BYTES   = 16;

  localparam int unsigned SHM_AXI_ID_W    = 4;
  localparam int unsigned SHM_AXI_DATA_W  = 128;
  localparam int unsigned SHM_AXI_STRB_W  = SHM_AXI_DATA_W / 8;
  localparam int unsigned SHM_LITE_ADDR_W = 32;
  localparam int unsigned SHM_LITE_DATA_W = 32;

  localparam int unsigned SHM_DMA_LEN_W   = 16;   // bytes, 1 to 65,535
  localparam int unsigned SHM_DMA_TAG_W   = 8;
  localparam int unsigned SHM_BEAT_BYTES  = SHM_AXI_DATA_W / 8;

  // ===========================================================================
  // Sub-block interleaver pattern
  // ===========================================================================

  // 38.212 Table 5.4.1.1-1, P(i)
  localparam logic [4:0] SHM_SUBBLOCK_PATTERN[32] = '{
      5'd0,
      5'd1,
      5'd2,
      5'd4,
      5'd3,
      5'd5,
      5'd6,
      5'd7,
      5'd8,
      5'd16,
      5'd9,
      5'd17,
      5'd10,
      5'd18,
      5'd11,
      5'd19,
      5'd12,
      5'd20,
      5'd13,
      5'd21,
      5'd14,
      5'd22,
      5'd15,
      5'd23,
      5'd24,
      5'd25,
      5'd26,
      5'd28,
      5'd27,
      5'd29,
      5'd30,
      5'd31
  };

  // ===========================================================================
  // Encodings
  // ===========================================================================

  // rate matching
  typedef enum logic [1:0] {
    SHM_RM_REPEAT   = 2'd0,
    SHM_RM_PUNCTURE = 2'd1,
    SHM_RM_SHORTEN  = 2'd2
  } shm_rm_mode_e;

  // per-bit role in a slot's role memory
  typedef enum logic [1:0] {
    SHM_ROLE_FROZEN = 2'd0,
    SHM_ROLE_INFO   = 2'd1,
    SHM_ROLE_KZERO  = 2'd2,
    SHM_ROLE_PC     = 2'd3
  } shm_role_e;

  // Node type from the roles of a node's leaves, known-zero taken as frozen.
  // A node of two leaves (frozen, information) is a repetition node.
  typedef enum logic [2:0] {
    SHM_NODE_NONE = 3'd0,
    SHM_NODE_R0   = 3'd1,  // all frozen
    SHM_NODE_REP  = 3'd2,  // all frozen but the last
    SHM_NODE_R1   = 3'd3,  // all information
    SHM_NODE_SPC  = 3'd4   // the first frozen, the rest information, four leaves or more
  } shm_node_e;

  // completion status codes
  typedef enum logic [7:0] {
    SHM_ST_OK          = 8'h00,
    SHM_ST_OVERFLOW    = 8'h01,
    SHM_ST_PARAM_ERR   = 8'h10,
    SHM_ST_DESC_ERR    = 8'h11,
    SHM_ST_READ_ERR    = 8'h12,
    SHM_ST_WRITE_ERR   = 8'h13,
    SHM_ST_ABORTED     = 8'h14
  } shm_status_e;

  // descriptor types
  typedef enum logic [7:0] {
    SHM_DESC_SEARCH = 8'h01,
    SHM_DESC_PBCH   = 8'h02,
    SHM_DESC_UCI    = 8'h03,
    SHM_DESC_NOP    = 8'h10,
    SHM_DESC_FENCE  = 8'h11
  } shm_desc_type_e;

  // rings
  localparam int unsigned SHM_RING_SEARCH = 0;
  localparam int unsigned SHM_RING_PBCH   = 1;
  localparam int unsigned SHM_RING_UCI    = 2;
  localparam int unsigned SHM_RING_MAINT  = 3;

  // engine result status
  typedef enum logic [1:0] {
    SHM_DEC_MISS    = 2'd0,
    SHM_DEC_HIT     = 2'd1,
    SHM_DEC_LLR_ERR = 2'd2
  } shm_dec_status_e;

  // DMA clients
  localparam int unsigned SHM_RD_DESC    = 0;
  localparam int unsigned SHM_RD_CAND    = 1;
  localparam int unsigned SHM_RD_LLR     = 2;
  localparam int unsigned SHM_RD_PAYLOAD = 3;
  localparam int unsigned SHM_RD_CLIENTS = 4;

  localparam int unsigned SHM_WR_HIT     = 0;
  localparam int unsigned SHM_WR_PBCH    = 1;
  localparam int unsigned SHM_WR_CODED   = 2;
  localparam int unsigned SHM_WR_CPL     = 3;
  localparam int unsigned SHM_WR_CLIENTS = 4;

  // ===========================================================================
  // Jobs and descriptors
  // ===========================================================================

  // job tracker entry
  typedef struct packed {
    logic [SHM_RING_W-1:0] ring;
    logic [SHM_RJOB_W-1:0] entry;
  } shm_job_id_t;

  // parsed and checked search-set descriptor
  typedef struct packed {
    shm_job_id_t                                 job;
    logic [SHM_ADDR_W-1:0]                       cand_addr;
    logic [6:0]                                  cand_count;
    logic [SHM_ADDR_W-1:0]                       hit_addr;
    logic [15:0]                                 hit_cap;
    logic [SHM_DCI_SIZES-1:0]                    size_en;
    logic [SHM_DCI_SIZES-1:0][SHM_A_W-1:0]       size_a;
    logic [SHM_RNTIS-1:0]                        rnti_en;
    logic [SHM_RNTIS-1:0][SHM_RNTI_W-1:0]        rnti;
    logic [1:0]                                  list_log;
    logic                                        ee_dis;
    logic                                        fast_dis;
    logic [SHM_PM_W-1:0]                         metric_limit;
  } shm_set_desc_t;

  // parsed and checked PBCH descriptor
  typedef struct packed {
    shm_job_id_t                                 job;
    logic [SHM_ADDR_W-1:0]                       llr_addr;
    logic [SHM_CELL_W-1:0]                       cell_id;
    logic                                        lmax64;
    logic [1:0]                                  list_log;
    logic                                        ee_dis;
    logic                                        fast_dis;
    logic [SHM_PM_W-1:0]                         metric_limit;
    logic [SHM_ADDR_W-1:0]                       result_addr;
  } shm_pbch_desc_t;

  // parsed and checked UCI encode descriptor
  typedef struct packed {
    shm_job_id_t                                 job;
    logic [SHM_ADDR_W-1:0]                       payload_addr;
    logic [SHM_UCI_A_W-1:0]                      a;
    logic [SHM_E_W-1:0]                          e;
    logic [SHM_ADDR_W-1:0]                       out_addr;
  } shm_uci_desc_t;

  // one decode job, as dispatched to an engine slot
  typedef struct packed {
    logic [SHM_RING_W-1:0]                       ring;
    logic                                        pbch;
    logic [SHM_CELL_W-1:0]                       cell_id;
    logic                                        lmax64;
    logic [SHM_WIN_W-1:0]                        tag;
    logic [SHM_ADDR_W-1:0]                       llr_addr;
    logic [SHM_E_W-1:0]                          e;
    logic [SHM_A_W-1:0]                          a;
    logic [SHM_A_W-1:0]                          a_pad;
    logic [SHM_DEC_K_W-1:0]                      k;
    logic [SHM_N_LOG_W-1:0]                      n_log;
    shm_rm_mode_e                                rm_mode;
    logic [1:0]                                  list_log;
    logic [SHM_RNTIS-1:0]                        rnti_en;
    logic [SHM_RNTIS-1:0][SHM_RNTI_W-1:0]        rnti;
    logic                                        ee_dis;
    logic                                        fast_dis;
    logic [SHM_PM_W-1:0]                         metric_limit;
  } shm_dec_job_t;

  typedef struct packed {
    logic         slot;
    shm_dec_job_t job;
  } shm_slot_job_t;

  // engine result; an aborted one is taken and discarded by the search unit
  typedef struct packed {
    logic [SHM_WIN_W-1:0]   tag;
    logic                   aborted;
    shm_dec_status_e        status;
    logic                   early_exit;
    logic [1:0]             rnti_idx;
    logic [SHM_A_MAX-1:0]   payload;
    logic [SHM_PM_W-1:0]    metric;
    logic [SHM_CYC_W-1:0]   cycles;
  } shm_dec_result_t;

  // engine state seen by dispatch, rate recovery and the counters
  typedef struct packed {
    logic [SHM_SLOTS-1:0]   slot_free;
    logic                   active;
    logic [SHM_CYC_W-1:0]   remaining;
    logic                   movable;     // decoding, with a loaded job waiting beside it
    logic                   wait_slot;   // slot of that waiting job
    logic [SHM_SLOTS-1:0]   taken;       // slot whose job the engine took last cycle
    logic                   moved;       // a waiting job left last cycle
    logic                   job_done;
    logic                   early_exit;
  } shm_eng_status_t;

  // ===========================================================================
  // Slot preparation
  // ===========================================================================

  // Construction request. A decode construction is written into an entry
  // of the construction store, an encode construction into the encoder.
  typedef struct packed {
    logic [SHM_RING_W-1:0]  ring;
    logic [SHM_ENTRY_W-1:0] entry;
    logic                   encode;
    logic                   ilv_en;
    logic [SHM_ENC_K_W-1:0] k;
    logic [SHM_E_W-1:0]     e;
    logic [SHM_N_LOG_W-1:0] n_log;
    shm_rm_mode_e           rm_mode;
    logic [SHM_A_W-1:0]     a;
    logic [SHM_A_W-1:0]     a_pad;
    logic                   crc_dci;
    logic [1:0]             n_pc;
    logic                   n_pc_wm;
  } shm_cons_req_t;

  typedef enum logic [1:0] {
    SHM_CONS_ROLE  = 2'd0,
    SHM_CONS_ILV   = 2'd1,
    SHM_CONS_PARAM = 2'd2
  } shm_cons_kind_e;

  // Construction output row, 16 entries. Roles use bits 1:0 of each entry.
  // A decode role row also gives, in bits 4:2 of entry j, the type of node j
  // of its 16 leaves: j 0 to 7 the pairs, 8 to 11 the nodes of four, 12 and
  // 13 those of eight, 14 the node of sixteen. Entry 15 bits 4:2 are zero.
  typedef struct packed {
    logic [SHM_ENTRY_W-1:0]                      entry;
    logic                                        encode;
    shm_cons_kind_e                              kind;
    logic [SHM_ROW_W-1:0]                        row;
    logic [SHM_ROW_LLRS-1:0][7:0]                data;
    logic                                        last;
  } shm_cons_row_t;

  // construction row from the store into a slot, in the format above
  typedef struct packed {
    logic [SHM_ENG_W-1:0]                        engine;
    logic                                        slot;
    logic                                        encode;
    shm_cons_kind_e                              kind;
    logic [SHM_ROW_W-1:0]                        row;
    logic [SHM_ROW_LLRS-1:0][7:0]                data;
    logic                                        last;
  } shm_cons_wr_t;

  // Construction of a dispatched job, the key of the store. It holds A as
  // well as A', because the known-zero bits and the node types depend on A.
  typedef struct packed {
    logic [SHM_DEC_K_W-1:0] k;
    logic [SHM_E_W-1:0]     e;
    logic [SHM_N_LOG_W-1:0] n_log;
    shm_rm_mode_e           rm_mode;
    logic [SHM_A_W-1:0]     a;
    logic [SHM_A_W-1:0]     a_pad;
    logic                   crc_dci;
  } shm_cons_key_t;

  // write of a store entry into a slot
  typedef struct packed {
    logic [SHM_ENTRY_W-1:0] entry;
    logic [SHM_ENG_W-1:0]   engine;
    logic                   slot;
  } shm_store_fill_t;

  // LLR prefetch of a dispatched job, ahead of its slot
  typedef struct packed {
    logic [SHM_RING_W-1:0]  ring;
    logic [SHM_ADDR_W-1:0]  llr_addr;
    logic [SHM_E_W-1:0]     e;
    logic [SHM_N_LOG_W-1:0] n_log;
    shm_rm_mode_e           rm_mode;
  } shm_rrec_req_t;

  // Slot of the oldest prefetched job that is neither bound nor dropped. A
  // prefetched job of a ring is dropped, while unbound, in every cycle in
  // which that ring's abort is high, and is never bound in such a cycle.
  typedef struct packed {
    logic [SHM_ENG_W-1:0]   engine;
    logic                   slot;
  } shm_rrec_bind_t;

  // A loaded job waiting beside a decode leaves its slot for a slot of the
  // idle engine. Its LLRs are read out again from the buffer that holds
  // them until the job starts.
  typedef struct packed {
    shm_rrec_bind_t         from;
    shm_rrec_bind_t         to;
  } shm_rrec_move_t;

  // one role row of a slot as the engine reads it
  typedef struct packed {
    shm_node_e [SHM_ROW_NODES-1:0]  node;
    logic      [SHM_ROW_LLRS-1:0][1:0] role;
  } shm_role_row_t;

  // channel LLR row into a slot, natural order
  typedef struct packed {
    logic [SHM_ENG_W-1:0]                        engine;
    logic                                        slot;
    logic [SHM_ROW_W-2:0]                        row;
    logic [SHM_ROW_LLRS-1:0][SHM_LLR_W-1:0]      llr;
    logic                                        last;
    logic                                        err;
  } shm_llr_wr_t;

  // ===========================================================================
  // Encoder
  // ===========================================================================

  // one code block from the polar transform to rate matching and output
  typedef struct packed {
    shm_job_id_t            job;
    logic                   err;         // payload read failed, no code bits follow
    logic                   first;       // first block of the job
    logic                   last;        // last block of the job
    logic [SHM_N_LOG_W-1:0] n_log;
    shm_rm_mode_e           rm_mode;
    logic [SHM_E_W-1:0]     e_r;         // output bits of this block
    logic [SHM_E_W-1:0]     e_total;     // output bits of the job
    logic [SHM_ADDR_W-1:0]  out_addr;    // first byte of the job's output
  } shm_enc_blk_t;

  // code word d in natural order, bit j of word w is d_(32 w + j)
  typedef struct packed {
    logic [SHM_ENC_WORD_W-1:0] data;
    logic                      last;
  } shm_enc_word_t;

  // ===========================================================================
  // DMA clients
  // ===========================================================================

  typedef struct packed {
    logic [SHM_ADDR_W-1:0]    addr;
    logic [SHM_DMA_LEN_W-1:0] len;
    logic [SHM_DMA_TAG_W-1:0] tag;
  } shm_dma_rd_req_t;

  // realigned read data, byte 0 of beat 0 is the request's first byte
  typedef struct packed {
    logic [SHM_AXI_DATA_W-1:0] data;
    logic [SHM_DMA_TAG_W-1:0]  tag;
    logic                      last;
    logic                      err;
  } shm_dma_rd_rsp_t;

  typedef struct packed {
    logic [SHM_ADDR_W-1:0]    addr;
    logic [SHM_DMA_LEN_W-1:0] len;
    logic [SHM_DMA_TAG_W-1:0] tag;
  } shm_dma_wr_req_t;

  // write data, packed from the request's first byte
  typedef struct packed {
    logic [SHM_AXI_DATA_W-1:0] data;
    logic                      last;
  } shm_dma_wr_dat_t;

  typedef struct packed {
    logic [SHM_DMA_TAG_W-1:0] tag;
    logic                     err;
  } shm_dma_wr_rsp_t;

  // ===========================================================================
  // Job tracker
  // ===========================================================================

  typedef struct packed {
    shm_job_id_t  job;
    shm_status_e  status;
    logic [15:0]  count;
    logic [15:0]  skipped;
    logic [7:0]   fail_idx;
  } shm_cpl_req_t;

  // ===========================================================================
  // AXI4 master, 128-bit data
  // ===========================================================================

  typedef struct packed {
    logic [SHM_AXI_ID_W-1:0] id;
    logic [SHM_ADDR_W-1:0]   addr;
    logic [7:0]              len;
    logic [2:0]              size;
    logic [1:0]              burst;
    logic                    lock;
    logic [3:0]              cache;
    logic [2:0]              prot;
    logic [3:0]              qos;
  } shm_axi_ax_t;

  typedef struct packed {
    logic [SHM_AXI_DATA_W-1:0] data;
    logic [SHM_AXI_STRB_W-1:0] strb;
    logic                      last;
  } shm_axi_w_t;

  typedef struct packed {
    logic [SHM_AXI_ID_W-1:0] id;
    logic [1:0]              resp;
  } shm_axi_b_t;

  typedef struct packed {
    logic [SHM_AXI_ID_W-1:0]   id;
    logic [SHM_AXI_DATA_W-1:0] data;
    logic [1:0]                resp;
    logic                      last;
  } shm_axi_r_t;

  typedef struct packed {
    shm_axi_ax_t aw;
    logic        aw_valid;
    shm_axi_w_t  w;
    logic        w_valid;
    logic        b_ready;
    shm_axi_ax_t ar;
    logic        ar_valid;
    logic        r_ready;
  } shm_axi_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       w_ready;
    shm_axi_b_t b;
    logic       b_valid;
    logic       ar_ready;
    shm_axi_r_t r;
    logic       r_valid;
  } shm_axi_rsp_t;

  localparam logic [1:0] SHM_AXI_OKAY   = 2'b00;
  localparam logic [1:0] SHM_AXI_SLVERR = 2'b10;
  localparam logic [1:0] SHM_AXI_DECERR = 2'b11;
  localparam logic [1:0] SHM_AXI_INCR   = 2'b01;

  // ===========================================================================
  // AXI4-Lite slave, 32-bit data
  // ===========================================================================

  typedef struct packed {
    logic [SHM_LITE_ADDR_W-1:0] addr;
    logic [2:0]                 prot;
  } shm_lite_ax_t;

  typedef struct packed {
    logic [SHM_LITE_DATA_W-1:0]   data;
    logic [SHM_LITE_DATA_W/8-1:0] strb;
  } shm_lite_w_t;

  typedef struct packed {
    logic [SHM_LITE_DATA_W-1:0] data;
    logic [1:0]                 resp;
  } shm_lite_r_t;

  typedef struct packed {
    shm_lite_ax_t aw;
    logic         aw_valid;
    shm_lite_w_t  w;
    logic         w_valid;
    logic         b_ready;
    shm_lite_ax_t ar;
    logic         ar_valid;
    logic         r_ready;
  } shm_lite_req_t;

  typedef struct packed {
    logic        aw_ready;
    logic        w_ready;
    logic [1:0]  b_resp;
    logic        b_valid;
    logic        ar_ready;
    shm_lite_r_t r;
    logic        r_valid;
  } shm_lite_rsp_t;

  // ===========================================================================
  // Rate-matching geometry (38.212 clause 5.3.1), comparisons and shifts only
  // ===========================================================================

  // smallest c with 2^c >= x, for x >= 1
  function automatic logic [SHM_N_LOG_W:0] shm_ceil_log2(input logic [SHM_E_W+3:0] x);
    logic [SHM_N_LOG_W:0] c;
    c = '0;
    for (int unsigned i = 0; i < SHM_E_W + 4; i++) begin
      if ((18'(1) << i) < 18'(x)) begin
        c = (SHM_N_LOG_W + 1)'(i + 1);
      end
    end
    return c;
  endfunction

  function automatic logic [SHM_N_LOG_W-1:0] shm_n_log(input logic [SHM_ENC_K_W-1:0] k,
                                                      input logic [SHM_E_W-1:0] e,
                                                      input logic [SHM_N_LOG_W-1:0] n_log_max);
    logic [SHM_N_LOG_W:0] ce;
    logic [SHM_N_LOG_W:0] n1;
    logic [SHM_N_LOG_W:0] n2;
    logic [SHM_N_LOG_W:0] n;
    logic [SHM_E_W+3:0]   e8;
    logic [SHM_E_W+3:0]   nine_half;
    logic [SHM_E_W+3:0]   k16;
    logic [SHM_E_W+3:0]   e9;

    ce        = shm_ceil_log2(18'(e));
    e8        = 18'(e) << 3;
    nine_half = (18'(9) << ce) >> 1;
    k16       = 18'(k) << 4;
    e9        = 18'(e) * 18'd9;
    n1        = (e8 <= nine_half && k16 < e9) ? ce - 1'b1 : ce;
    n2        = shm_ceil_log2(18'(k) << 3);
    n         = n1;
    if (n2 < n) n = n2;
    if ((SHM_N_LOG_W + 1)'(n_log_max) < n) n = (SHM_N_LOG_W + 1)'(n_log_max);
    if (n < 5) n = 5;
    return n[SHM_N_LOG_W-1:0];
  endfunction

  function automatic shm_rm_mode_e shm_rm_mode(input logic [SHM_ENC_K_W-1:0] k,
                                              input logic [SHM_E_W-1:0] e,
                                              input logic [SHM_N_LOG_W-1:0] n_log);
    logic [SHM_E_W+3:0] n;
    n = 18'(1) << n_log;
    if (18'(e) >= n) return SHM_RM_REPEAT;
    if ((18'(k) << 4) <= 18'(e) * 18'd7) return SHM_RM_PUNCTURE;
    return SHM_RM_SHORTEN;
  endfunction

endpackage
