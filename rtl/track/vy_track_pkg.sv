// Widths, port formats, table words and fixed latencies of the read-reference tracker.
package vy_track_pkg;

  // Geometry
  localparam int unsigned BlockW = 16;
  localparam int unsigned PtW = 2;
  localparam int unsigned MaxPageTypes = 4;
  localparam int unsigned StepW = 2;
  localparam int unsigned StrobeW = 3;
  localparam int unsigned MaxStrobes = 7;
  localparam int unsigned MaxGaps = MaxStrobes - 1;
  localparam int unsigned IdW = 8;

  // Strobe pages
  localparam int unsigned AxisW = 128;
  localparam int unsigned BeatsPerPage = 72;
  localparam int unsigned BeatW = 7;
  localparam int unsigned BeatCountW = 8;
  localparam int unsigned GapW = 14;

  // Table arithmetic
  localparam int unsigned OfsW = 8;
  localparam int unsigned CorrW = 12;
  localparam int unsigned LevelW = 16;
  localparam int unsigned LevelFrac = 4;
  localparam int unsigned LevelIntW = LevelW - LevelFrac;
  localparam int unsigned ConfW = 2;
  localparam int unsigned ConfMax = 3;
  localparam int unsigned GainW = 4;
  localparam int unsigned AlphaW = 3;
  localparam int unsigned AlphaMax = LevelFrac;

  // Registers
  localparam int unsigned AxilAw = 12;
  localparam int unsigned AxilDw = 32;
  localparam int unsigned CounterW = 32;

  // Fixed latencies, in cycles
  localparam int unsigned LatUpdate = 4;  // op entry cycle to its write-back cycle
  localparam int unsigned LatValley = 5;  // last beat of a read to its valley op's entry cycle
  localparam int unsigned LatLookup = 4;  // lookup acceptance to its response with ready high
  localparam int unsigned RspDepth = 8;  // response FIFO entries, at least LatLookup + 2
  localparam int unsigned AlarmDepth = 16;
  localparam int unsigned AlarmLevelW = 8;

  typedef logic signed [OfsW-1:0] ofs_t;
  typedef logic [BlockW-1:0] block_t;
  typedef logic [PtW-1:0] ptype_t;
  typedef logic [StepW-1:0] step_t;

  typedef enum logic [1:0] {
    CauseNone  = 2'd0,
    CauseLimit = 2'd1,
    CauseTrack = 2'd2,
    CauseFail  = 2'd3
  } cause_e;

  // Sense stream TUSER, constant over a page
  typedef struct packed {
    ofs_t               offset;
    logic [StrobeW-1:0] strobe;
    step_t              step;
    ptype_t             ptype;
    block_t             block;
  } sense_hdr_t;

  // Decode result record
  typedef struct packed {
    logic [CorrW-1:0] corrected;
    logic             failed;
    step_t            step;
    ptype_t           ptype;
    block_t           block;
  } result_t;

  // Block event
  typedef struct packed {
    logic   erase;
    block_t block;
  } event_t;

  // Lookup request and response
  typedef struct packed {
    step_t          step;
    ptype_t         ptype;
    block_t         block;
    logic [IdW-1:0] id;
  } lk_req_t;

  typedef struct packed {
    logic                  error;
    logic                  pending;
    logic [ConfW-1:0]      conf;
    ofs_t [MaxStrobes-1:0] offsets;
    logic [IdW-1:0]        id;
  } lk_rsp_t;

  // Main table, one field per page type
  typedef struct packed {
    logic              pending;
    logic              armed;
    logic [ConfW-1:0]  conf;
    logic [LevelW-1:0] level;
    ofs_t              offset;
  } track_field_t;

  typedef track_field_t [MaxPageTypes-1:0] track_word_t;

  // Lookup copy, one field per page type
  typedef struct packed {
    logic             pending;
    logic [ConfW-1:0] conf;
    ofs_t             offset;
  } lookup_field_t;

  typedef lookup_field_t [MaxPageTypes-1:0] lookup_word_t;

  localparam int unsigned FieldW = $bits(track_field_t);
  localparam int unsigned WordW = $bits(track_word_t);
  localparam int unsigned LookupFieldW = $bits(lookup_field_t);
  localparam int unsigned LookupWordW = $bits(lookup_word_t);
  localparam int unsigned SenseHdrW = $bits(sense_hdr_t);
  localparam int unsigned ResultW = $bits(result_t);
  localparam int unsigned EventW = $bits(event_t);
  localparam int unsigned LkReqW = $bits(lk_req_t);
  localparam int unsigned LkRspW = $bits(lk_rsp_t);

  // Alarm queue entry
  typedef struct packed {
    cause_e cause;
    ptype_t ptype;
    block_t block;
  } alarm_t;

  localparam int unsigned AlarmW = $bits(alarm_t);

  // Valley operation from the sense unit, valid in its entry cycle. Its valley offset
  // follows separately in the update cycle.
  typedef struct packed {
    ptype_t ptype;
    block_t block;
  } valley_t;

  // Firmware operations of the register slave
  typedef enum logic [1:0] {
    FwRead  = 2'd0,
    FwWrite = 2'd1,
    FwPop   = 2'd2
  } fw_cmd_e;

  // Configuration registers as the units use them
  typedef struct packed {
    ofs_t [2:0][MaxStrobes-1:0] ofs_step;
    ofs_t [MaxPageTypes-1:0]    def_ofs;
    ofs_t                       ofs_max;
    ofs_t                       ofs_min;
    logic [LevelIntW-1:0]       err_low;
    logic [LevelIntW-1:0]       err_high;
    logic [AlphaW-1:0]          alpha;
    logic [GainW-1:0]           gain;
    logic                       qlc;
    logic                       enable;
  } track_cfg_t;

endpackage
