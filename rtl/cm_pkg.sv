// ============================================================================
// cm_pkg.sv : shared widths, types and timing constants
// ============================================================================

package cm_pkg;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned NUM_CHANNELS = 16;
  localparam int unsigned NUM_PAIRS = NUM_CHANNELS / 2;
  localparam int unsigned CHANNEL_W = 4;
  localparam int unsigned PAIR_W = 3;

  localparam int unsigned SAMPLE_W = 14;
  localparam int unsigned SIGNED_W = SAMPLE_W + 1;
  localparam int unsigned SAMPLE_INDEX_W = 10;
  localparam int unsigned BASELINE_FRAC = 8;
  localparam int unsigned BASELINE_W = SAMPLE_W + BASELINE_FRAC;
  localparam int unsigned HISTORY_DEPTH = 16;
  localparam int unsigned LAG_MAX = 8;

  localparam int unsigned PRE_MAX = 16;
  localparam int unsigned PEAK_WIN_MAX = 16;
  localparam int unsigned GATE_W = 8;
  localparam int unsigned SUM_W = 23;
  localparam int unsigned DEAD_TIME_W = 12;
  localparam int unsigned REARM_TIMEOUT_W = 12;

  localparam int unsigned FEATURE_W = 21;
  localparam int unsigned NUM_FEATURES = 8;
  localparam int unsigned FEATURE_IDX_W = 3;

  localparam int unsigned STAMP_W = 13;
  localparam int unsigned LATENCY_W = 12;
  localparam int unsigned TS_W = 48;
  localparam int unsigned FRAC_W = 4;
  localparam int unsigned TIME_W = TS_W + FRAC_W;
  localparam int unsigned CFD_OFFSET_W = 6;
  localparam int unsigned FINE_W = CFD_OFFSET_W + FRAC_W;
  localparam int unsigned SEQ_W = 16;

  localparam int unsigned TREE_DEPTH = 6;
  localparam int unsigned MAX_TREES = 64;
  localparam int unsigned TREE_W = 6;
  localparam int unsigned TREE_COUNT_W = 7;
  localparam int unsigned NODE_W = 25;
  localparam int unsigned THRESHOLD_W = 21;
  localparam int unsigned RATIO_K_W = 4;
  localparam int unsigned RATIO_C_W = 12;
  localparam int unsigned LEAF_W = 16;
  localparam int unsigned LEAF_PAIR_W = 2 * LEAF_W;
  localparam int unsigned BASE_SCORE_W = 16;
  localparam int unsigned SCORE_W = 24;

  // Model banks
  localparam int unsigned NUM_BANKS = 2;

  // Model classes of a bank's softmax model, n_b of 1 to 4
  localparam int unsigned MODEL_CLASSES = 4;
  localparam int unsigned MODEL_CLASS_W = 2;

  localparam int unsigned REL_QUEUE_DEPTH = 8;

  localparam int unsigned HIST_BINS_W = 6;
  localparam int unsigned HIST_BIN_W = 24;

  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_MAX_BEATS = 16;

  localparam int unsigned EVENT_WORDS = 5;
  localparam int unsigned EVENT_BYTES = EVENT_WORDS * AXI_DATA_W / 8;

  // Waveform entries: a two-word header and four samples a word. The
  // capture length field holds the sample count minus one.
  localparam int unsigned CAPTURE_LEN_W = 8;
  localparam int unsigned CAPTURE_MAX = 256;
  localparam int unsigned WAVE_HEADER_WORDS = 2;
  localparam int unsigned WAVE_SAMPLE_WORDS_MAX = CAPTURE_MAX / 4;

  localparam int unsigned COUNTER_W = 32;

  // ==========================================================================
  // Fixed latencies, in clk_i cycles
  // ==========================================================================
  // Feature stream delay behind the live stream, in samples
  localparam int unsigned READ_DELAY = 40;
  localparam int unsigned READ_DELAY_CYCLES = 2 * READ_DELAY;

  // Feature record: presented to cm_arb FEAT_LATENCY cycles after the
  // readback of the last long-gate sample, held in the slot one cycle later
  localparam int unsigned FEAT_LATENCY = 23;

  // Holding time F(ch) = 2 * (long - pre) + FEATURE_BASE, from the slot cycle
  localparam int unsigned FEATURE_BASE = READ_DELAY_CYCLES - 2 + FEAT_LATENCY + 1;

  // Largest port age of a sample (port cycle to slot cycle)
  localparam int unsigned AGE_MAX = 2;

  // A held pulse can issue its first tree ARB_ELIGIBLE cycles after holding
  localparam int unsigned ARB_ELIGIBLE = 1;

  // Last tree issued to decision record presented
  localparam int unsigned ENGINE_DEPTH = 28;

  // Decision presented to the earliest release
  localparam int unsigned RELEASE_SETUP = 3;

  // Timestamp reads the sync value this many cycles after sync_i is sampled
  localparam int unsigned SYNC_DELAY = 4;

  // CFD lane: request to result
  localparam int unsigned CFD_LATENCY = 4;

  // Timestamp history depth: entry i holds TS(k - i) in the cycle ending at edge k
  localparam int unsigned TS_HIST_DEPTH = 4;

  // Swap edge e_s to the new active bank, ARM clear and the drain start
  localparam int unsigned SWAP_DELAY = 3;

  // Default latency
  localparam logic [LATENCY_W-1:0] LATENCY_RESET = LATENCY_W'(1024);

  // ==========================================================================
  // Classes and sinks
  // ==========================================================================
  typedef enum logic [1:0] {
    CLASS_GAMMA     = 2'd0,
    CLASS_NEUTRON   = 2'd1,
    CLASS_PILEUP    = 2'd2,
    CLASS_SATURATED = 2'd3
  } class_e;

  localparam int unsigned NUM_CLASSES = 4;
  localparam int unsigned NUM_SINKS = 3;

  // Decision class of each model class after reset: 0 neutron, 1 gamma,
  // 2 pile-up, 3 gamma
  typedef class_e [MODEL_CLASSES-1:0] class_map_t;
  localparam class_map_t CLASS_MAP_RESET = {CLASS_GAMMA, CLASS_PILEUP, CLASS_GAMMA, CLASS_NEUTRON};
  localparam int unsigned SINK_EVENT = 0;
  localparam int unsigned SINK_WAVEFORM = 1;
  localparam int unsigned SINK_HISTOGRAM = 2;
  localparam int unsigned SINK_TABLE_W = NUM_CLASSES * NUM_SINKS;

  // Flags feature bits
  localparam int unsigned FLAG_SATURATED = 0;
  localparam int unsigned FLAG_PILEUP = 1;
  localparam int unsigned FLAG_NEG_TAIL = 2;
  localparam int unsigned FLAG_CFD_EARLY = 3;
  localparam int unsigned FLAG_UNDERRUN = 4;

  // Feature indices
  localparam int unsigned FEAT_SHORT = 0;
  localparam int unsigned FEAT_LONG = 1;
  localparam int unsigned FEAT_TAIL1 = 2;
  localparam int unsigned FEAT_TAIL2 = 3;
  localparam int unsigned FEAT_PEAK = 4;
  localparam int unsigned FEAT_RISE = 5;
  localparam int unsigned FEAT_ENERGY = 6;
  localparam int unsigned FEAT_FLAGS = 7;

  typedef logic signed [FEATURE_W-1:0] feature_t;
  typedef feature_t [NUM_FEATURES-1:0] feature_vec_t;

  // ==========================================================================
  // Configuration from cm_regs
  // ==========================================================================
  typedef struct packed {
    logic                      enable;
    logic                      polarity;
    logic [3:0]                baseline_shift;
    logic [3:0]                deriv_lag;
    logic [SAMPLE_W-1:0]       sat_low;
    logic [SAMPLE_W-1:0]       sat_high;
    logic [SAMPLE_W-1:0]       trig_threshold;
    logic [SAMPLE_W-1:0]       rearm_threshold;
    logic [SAMPLE_W-1:0]       pileup_threshold;
    logic [DEAD_TIME_W-1:0]    dead_time;
    logic [REARM_TIMEOUT_W-1:0] rearm_timeout;
    logic [4:0]                pre_trigger;
    logic [GATE_W-1:0]         short_len;
    logic [GATE_W-1:0]         long_len;
    logic [GATE_W-1:0]         tail1_start;
    logic [GATE_W-1:0]         tail2_start;
    logic [4:0]                peak_window;
    logic [2:0]                sum_shift;
    logic [7:0]                cfd_fraction;
    logic [15:0]               energy_gain;
    logic [4:0]                energy_shift;
    logic signed [15:0]        energy_offset;
    logic [NUM_BANKS-1:0][SCORE_W-1:0] score_threshold;
    logic [SINK_TABLE_W-1:0]   sink_table;
    logic [CAPTURE_LEN_W-1:0]  capture_len;
  } channel_cfg_t;

  typedef channel_cfg_t [NUM_CHANNELS-1:0] channel_cfg_vec_t;

  typedef logic [TS_HIST_DEPTH-1:0][TS_W-1:0] ts_hist_t;

  // Per-bank fields, indexed by bank, then by model class. Base scores are
  // signed where used. class_last is n_b - 1.
  typedef logic [MODEL_CLASSES-1:0][BASE_SCORE_W-1:0] base_scores_t;

  typedef struct packed {
    logic                                        run;
    logic [TREE_COUNT_W-1:0]                     tree_max;
    logic [NUM_BANKS-1:0][TREE_COUNT_W-1:0]      tree_count;
    base_scores_t [NUM_BANKS-1:0]                base_score;
    logic [NUM_BANKS-1:0][MODEL_CLASS_W-1:0]     class_last;
    class_map_t [NUM_BANKS-1:0]                  class_map;
    logic [LATENCY_W-1:0]                        latency;
    logic [TS_W-1:0]                             sync_value;
  } global_cfg_t;

  // Bank of new triggers, and the drain after a swap. While draining, a
  // pulse whose stamp is at or after swap_stamp (modulo 8,192, within half
  // a turn) uses the active bank, and an earlier one the other bank.
  typedef struct packed {
    logic               active;
    logic               draining;
    logic [STAMP_W-1:0] swap_stamp;
  } bank_state_t;

  typedef struct packed {
    logic                  enable;
    logic [AXI_ADDR_W-1:0] base;
    logic [AXI_ADDR_W-1:0] size;
    logic [AXI_ADDR_W-1:0] read_ptr;
    logic [AXI_ADDR_W-1:0] watermark;
  } ring_cfg_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] write_ptr;
    logic                  stopped;
    logic                  draining;
    logic                  busy;
  } ring_status_t;

  typedef struct packed {
    logic signed [SCORE_W-1:0]   score_offset;
    logic [4:0]                  score_shift;
    logic signed [FEATURE_W-1:0] energy_offset;
    logic [4:0]                  energy_shift;
  } hist_cfg_t;

  // ==========================================================================
  // Pair sample stream: cm_adc to cm_front and cm_wbuf
  // ==========================================================================
  typedef struct packed {
    logic                      valid;
    logic                      odd;
    logic [SAMPLE_W-1:0]       code;
    logic                      saturated;
    logic                      repeated;
    logic                      age_two;
    logic [SAMPLE_INDEX_W-1:0] index;
  } pair_sample_t;

  // ==========================================================================
  // Trigger events: cm_front to cm_feat
  // ==========================================================================
  typedef struct packed {
    logic                       valid;
    logic                       odd;
    logic [SAMPLE_INDEX_W-1:0]  gate_start;
    logic [STAMP_W-1:0]         stamp;
    logic [TS_W-1:0]            timestamp;
    logic [SAMPLE_W-1:0]        baseline;
    logic signed [SIGNED_W-1:0] peak;
    logic [SEQ_W-1:0]           seq;
  } trigger_t;

  typedef struct packed {
    logic valid;
    logic odd;
    logic pileup;
  } gate_end_t;

  // ==========================================================================
  // Feature stream: cm_wbuf to cm_feat
  // ==========================================================================
  typedef struct packed {
    logic                      valid;
    logic                      odd;
    logic [SAMPLE_INDEX_W-1:0] index;
    logic [SAMPLE_W-1:0]       code;
    logic                      saturated;
    logic                      repeated;
  } readback_t;

  // ==========================================================================
  // CFD lane: cm_feat to cm_time and back
  // ==========================================================================
  typedef struct packed {
    logic                       valid;
    logic                       odd;
    logic signed [SIGNED_W-1:0] below;
    logic signed [SIGNED_W-1:0] above;
    logic [22:0]                level;
  } cfd_request_t;

  typedef struct packed {
    logic              valid;
    logic              odd;
    logic [FRAC_W-1:0] fraction;
  } cfd_result_t;

  // ==========================================================================
  // Pulse context: cm_feat to cm_arb, and through cm_tree
  // ==========================================================================
  // cfd_offset is o, the crossing's offset in samples from the trigger
  // sample as the time base uses it (-PRE for an early crossing)
  typedef struct packed {
    logic [CHANNEL_W-1:0]           channel;
    feature_vec_t                   features;
    logic [STAMP_W-1:0]             stamp;
    logic [TIME_W-1:0]              time_stamp;
    logic signed [CFD_OFFSET_W-1:0] cfd_offset;
    logic [SAMPLE_W-1:0]            baseline;
    logic [SEQ_W-1:0]               seq;
  } pulse_t;

  typedef struct packed {
    logic   valid;
    pulse_t pulse;
  } feature_record_t;

  // ==========================================================================
  // Tree issue: cm_arb to cm_tree
  // ==========================================================================
  typedef struct packed {
    logic              valid;
    logic              first;
    logic              last;
    logic              bank;
    logic [TREE_W-1:0] tree;
    pulse_t            pulse;
  } tree_issue_t;

  // ==========================================================================
  // Node words
  // ==========================================================================
  typedef struct packed {
    logic                          ratio;
    logic [FEATURE_IDX_W-1:0]      feature_i;
    logic signed [THRESHOLD_W-1:0] threshold;
  } threshold_node_t;

  typedef struct packed {
    logic                     ratio;
    logic [FEATURE_IDX_W-1:0] feature_i;
    logic [FEATURE_IDX_W-1:0] feature_j;
    logic [RATIO_K_W-1:0]     shift;
    logic [RATIO_C_W-1:0]     constant;
    logic [1:0]               reserved;
  } ratio_node_t;

  typedef union packed {
    threshold_node_t threshold;
    ratio_node_t     ratio;
  } node_t;

  // ==========================================================================
  // Decision record: cm_tree to cm_rel and cm_fab
  // ==========================================================================
  // The score is the margin m of model class 0 over the best other class
  typedef struct packed {
    logic                      valid;
    class_e                    class_id;
    logic [MODEL_CLASS_W-1:0]  model_class;
    logic                      bank;
    logic signed [SCORE_W-1:0] score;
    pulse_t                    pulse;
  } decision_t;

  // ==========================================================================
  // Model window: cm_regs to cm_tree
  // ==========================================================================
  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic                  bank;
    logic [TREE_W-1:0]     tree;
    logic [6:0]            word;
    logic [APB_DATA_W-1:0] data;
  } model_access_t;

  // ==========================================================================
  // Histogram: cm_fab to cm_hist
  // ==========================================================================
  typedef struct packed {
    logic                        valid;
    logic signed [SCORE_W-1:0]   score;
    logic signed [FEATURE_W-1:0] energy;
  } hist_hit_t;

  // ==========================================================================
  // Per-channel event strobes for counters
  // ==========================================================================
  typedef logic [NUM_CHANNELS-1:0] channel_mask_t;

  // ==========================================================================
  // Waveform capture: cm_fab to cm_wbuf, cm_wbuf and cm_fab to cm_dma
  // ==========================================================================
  localparam int unsigned WBUF_WORD_ADDR_W = 8;
  localparam int unsigned WAVE_WORDS_W = 7;

  // Capture read accepted at edge a returns its word in the cycle ending
  // with edge a + 1
  localparam int unsigned WBUF_CAPTURE_LATENCY = 1;

  typedef struct packed {
    logic                        valid;
    logic                        odd;
    logic [WBUF_WORD_ADDR_W-1:0] addr;
  } wbuf_read_t;

  typedef struct packed {
    logic                  ready;
    logic                  valid;
    logic                  odd;
    logic [AXI_DATA_W-1:0] data;
  } wbuf_data_t;

  typedef struct packed {
    logic                    valid;
    logic                    first;
    logic                    last;
    logic [WAVE_WORDS_W-1:0] words;  // entry length, valid with first
    logic [AXI_DATA_W-1:0]   data;
  } wave_word_t;

  // Record fields of a capture, kept until its header words are written
  localparam int unsigned WAVE_FLAGS_W = 9;
  localparam int unsigned WAVE_INDEX_W = $clog2(WAVE_SAMPLE_WORDS_MAX);

  // Cycles from the live sample a capture start is decided on to its last
  // pair buffer read, and the reach at which a waiting request is dropped
  localparam int unsigned WAVE_READ_BOUND = 96;
  localparam int unsigned WAVE_LATE_REACH = 4 * (2 ** WBUF_WORD_ADDR_W) + 3 - WAVE_READ_BOUND / 2;

  typedef struct packed {
    logic [CHANNEL_W-1:0]      channel;
    class_e                    class_id;
    logic [MODEL_CLASS_W-1:0]  model_class;
    logic                      bank;
    logic [SEQ_W-1:0]          seq;
    logic signed [SCORE_W-1:0] score;
    logic [TIME_W-1:0]         time_stamp;
    logic [WAVE_FLAGS_W-1:0]   flags;
    logic [CAPTURE_LEN_W-1:0]  capture_len;
  } wave_header_t;

  // ==========================================================================
  // Engine statistics: cm_arb to cm_regs
  // ==========================================================================
  typedef struct packed {
    logic        issue;
    logic        grant;
    logic [15:0] wait_cycles;
  } engine_stat_t;

  // ==========================================================================
  // Histogram window: cm_regs to cm_hist
  // ==========================================================================
  typedef struct packed {
    logic                     valid;
    logic [2*HIST_BINS_W-1:0] bin;
  } hist_read_t;

  typedef struct packed {
    logic                  valid;
    logic [HIST_BIN_W-1:0] data;
  } hist_rdata_t;

  // ==========================================================================
  // Ring events: cm_dma to cm_regs
  // ==========================================================================
  typedef struct packed {
    logic       drop;
    logic       error;
    logic [1:0] error_resp;
    logic       watermark;
  } ring_event_t;

  // ==========================================================================
  // Multiplicity analyzer: cm_regs to cm_msr and back
  // ==========================================================================
  localparam int unsigned MSR_EVENT_W = 5;
  localparam int unsigned MSR_PREDELAY_W = 10;
  localparam int unsigned MSR_GATE_W = 12;
  localparam int unsigned MSR_DELAY_W = 13;
  localparam int unsigned MSR_WINDOW_W = 16;
  localparam int unsigned MSR_BINS = 64;
  localparam int unsigned MSR_BIN_W = 6;
  localparam int unsigned MSR_VALUE_W = 48;
  localparam int unsigned MSR_HISTORY_WORDS = 2048;
  localparam int unsigned MSR_EDGES_PER_WORD = 7;
  localparam int unsigned MSR_TOTALS = 4;

  // Results of the analyzer window
  localparam int unsigned MSR_RESULT_W = 8;
  localparam int unsigned MSR_RESULT_RA = 0;
  localparam int unsigned MSR_RESULT_A = 64;
  localparam int unsigned MSR_RESULT_TRIGGERS = 128;
  localparam int unsigned MSR_RESULT_RA_SUM = 129;
  localparam int unsigned MSR_RESULT_A_SUM = 130;
  localparam int unsigned MSR_RESULT_EDGES = 131;
  localparam int unsigned MSR_RESULT_START_TS = 132;
  localparam int unsigned MSR_RESULTS = 133;

  // End of a run's last counted edge to IDLE, and the length of a clear
  localparam int unsigned MSR_DRAIN = 48;
  localparam int unsigned MSR_SWEEP = 80;

  // Reset values of the analyzer's registers
  localparam logic [NUM_CHANNELS-1:0] MSR_CHANNELS_RESET = '1;
  localparam logic [NUM_CLASSES-1:0] MSR_CLASSES_RESET = 4'b0010;
  localparam logic [MSR_PREDELAY_W-1:0] MSR_PREDELAY_RESET = MSR_PREDELAY_W'(8);
  localparam logic [MSR_GATE_W-1:0] MSR_GATE_RESET = MSR_GATE_W'(64);
  localparam logic [MSR_DELAY_W-1:0] MSR_DELAY_RESET = MSR_DELAY_W'(2048);

  typedef struct packed {
    logic [NUM_CHANNELS-1:0]   channels;
    logic [NUM_CLASSES-1:0]    classes;
    logic [MSR_PREDELAY_W-1:0] predelay;
    logic [MSR_GATE_W-1:0]     gate;
    logic [MSR_DELAY_W-1:0]    delay;
    logic [TS_W-1:0]           count_time;
  } msr_cfg_t;

  // One-cycle commands, seen by cm_msr at the edge after the write completes
  typedef struct packed {
    logic start;
    logic stop;
    logic clear;
  } msr_command_t;

  // State of the edge before, and the pulse of a run's end
  typedef struct packed {
    logic busy;
    logic clearing;
    logic filling;
    logic counting;
    logic draining;
    logic done;
    logic saturated;
    logic done_event;
  } msr_status_t;

  typedef struct packed {
    logic                    valid;
    logic [MSR_RESULT_W-1:0] result;
  } msr_read_t;

  typedef struct packed {
    logic                   valid;
    logic [MSR_VALUE_W-1:0] data;
  } msr_rdata_t;

  // One counted edge: its events and both multiplicities, unclamped
  typedef struct packed {
    logic                    valid;
    logic [MSR_EVENT_W-1:0]  events;
    logic [MSR_WINDOW_W-1:0] mult_ra;
    logic [MSR_WINDOW_W-1:0] mult_a;
  } msr_update_t;

  // ==========================================================================
  // Time of flight: cm_regs to cm_tof and back
  // ==========================================================================
  // Event times c = 8 r + f are in units of 1/8 cycle, modulo 2^16, with f =
  // 16 o + q the fine field that cm_rel presents with each strobe
  localparam int unsigned TOF_SLOTS = 8;
  localparam int unsigned TOF_SLOT_W = 3;
  localparam int unsigned TOF_TIME_W = 16;
  localparam int unsigned TOF_T0_W = 16;
  localparam int unsigned TOF_SHIFT_W = 3;
  localparam int unsigned TOF_BINS = 128;
  localparam int unsigned TOF_BIN_W = 7;
  localparam int unsigned TOF_VALUE_W = 32;

  // Both window ends lie within +-TOF_REACH units
  localparam int unsigned TOF_REACH = 16384;

  // Age in edges at which a stored event is dropped. No pair with an older
  // event can fall inside a window, and a 16-bit time aliases only past
  // 4,096 edges.
  localparam int unsigned TOF_DROP_AGE = 2112;

  // ENABLE cleared to IDLE, and the length of a clear
  localparam int unsigned TOF_DRAIN = 16;
  localparam int unsigned TOF_SWEEP = 136;

  // Reset values of a slot: start channel 2s, stop channel 2s + 1, gamma
  // starts, neutron stops, window [0, 128) units, disabled
  localparam logic [NUM_CLASSES-1:0] TOF_START_CLASSES_RESET = 4'b0001;
  localparam logic [NUM_CLASSES-1:0] TOF_STOP_CLASSES_RESET = 4'b0010;

  typedef struct packed {
    logic                       enable;
    logic [CHANNEL_W-1:0]       start_channel;
    logic [CHANNEL_W-1:0]       stop_channel;
    logic [NUM_CLASSES-1:0]     start_classes;
    logic [NUM_CLASSES-1:0]     stop_classes;
    logic signed [TOF_T0_W-1:0] window_start;
    logic [TOF_SHIFT_W-1:0]     width_shift;
  } tof_slot_cfg_t;

  typedef struct packed {
    logic                           enable;
    tof_slot_cfg_t [TOF_SLOTS-1:0]  slot;
  } tof_cfg_t;

  // One-cycle commands, seen by cm_tof at the edge after the write completes
  typedef struct packed {
    logic clear;
    logic run_start;
  } tof_command_t;

  // State of the edge before
  typedef struct packed {
    logic busy;
    logic clearing;
    logic pairing;
    logic draining;
    logic saturated;
  } tof_status_t;

  typedef struct packed {
    logic                  valid;
    logic [TOF_SLOT_W-1:0] slot;
    logic [TOF_BIN_W-1:0]  bin;
  } tof_read_t;

  typedef struct packed {
    logic                   valid;
    logic [TOF_VALUE_W-1:0] data;
  } tof_rdata_t;

  // ==========================================================================
  // Gain tracking: cm_regs to cm_gain, and the live gains to cm_feat
  // ==========================================================================
  // A lies in (-K, K) after every decision and K is at most 32,767, so a
  // stored accumulator fits 16 bits. The sum before the K correction needs 17.
  localparam int unsigned GAIN_VALUE_W = 16;
  localparam int unsigned GAIN_ACCUM_W = 16;
  localparam int unsigned GAIN_SUM_W = GAIN_ACCUM_W + 1;
  localparam int unsigned GAIN_WEIGHT_W = 8;
  localparam int unsigned GAIN_THRESHOLD_W = 16;
  localparam int unsigned GAIN_THRESHOLD_MAX = 32767;

  // Decision presented at t_d to the gain in effect from edge t_d + GAIN_UPDATE
  localparam int unsigned GAIN_UPDATE = 4;

  // Gain load of a pulse's energy multiplier, GAIN_LOAD edges before t_h
  localparam int unsigned GAIN_LOAD = 20;

  // Reset value of CH_ENERGY.GAIN, and so of every live gain
  localparam logic [GAIN_VALUE_W-1:0] GAIN_RESET = GAIN_VALUE_W'(256);

  // Reset values of the loop settings
  localparam logic signed [FEATURE_W-1:0] GAIN_EDGE_RESET = FEATURE_W'(4096);
  localparam logic [FEATURE_W-1:0] GAIN_HALF_RESET = FEATURE_W'(1024);
  localparam logic [GAIN_WEIGHT_W-1:0] GAIN_WEIGHT_RESET = GAIN_WEIGHT_W'(1);
  localparam logic [GAIN_THRESHOLD_W-1:0] GAIN_THRESHOLD_RESET = GAIN_THRESHOLD_W'(64);
  localparam logic [GAIN_VALUE_W-1:0] GAIN_STEP_RESET = GAIN_VALUE_W'(1);
  localparam logic [GAIN_VALUE_W-1:0] GAIN_STEP_LIMIT_RESET = GAIN_VALUE_W'(64);

  // E_c, H, a, b, K, S and M are global, and tracking is enabled per channel
  typedef struct packed {
    logic [NUM_CHANNELS-1:0]     enable;
    logic signed [FEATURE_W-1:0] edge_energy;
    logic [FEATURE_W-1:0]        half_width;
    logic [GAIN_WEIGHT_W-1:0]    low_weight;
    logic [GAIN_WEIGHT_W-1:0]    high_weight;
    logic [GAIN_THRESHOLD_W-1:0] threshold;
    logic [GAIN_VALUE_W-1:0]     step;
    logic [GAIN_VALUE_W-1:0]     limit;
  } gain_cfg_t;

  // One-cycle commands, seen by cm_gain at the edge after the write
  // completes: reload G from CH_ENERGY.GAIN and clear A, or clear A only
  typedef struct packed {
    logic [NUM_CHANNELS-1:0] reload;
    logic [NUM_CHANNELS-1:0] clear;
  } gain_command_t;

endpackage
