// Ring constants and the internal records of the record DMA
package bz_dma_pkg;

  import bz_pkg::*;

  localparam int unsigned NumRings = 3;
  localparam int unsigned RingBits = 2;
  localparam logic [RingBits-1:0] RingDump = 2'd0;
  localparam logic [RingBits-1:0] RingMeas = 2'd1;
  localparam logic [RingBits-1:0] RingSymbol = 2'd2;

  localparam int unsigned RingPtrBits = 16;
  localparam int unsigned BeatBits = AxiDataBits;
  localparam int unsigned BeatBytes = BeatBits / 8;

  localparam int unsigned DumpBeats = 6;
  localparam int unsigned DumpRecords = 8;
  localparam int unsigned SymbolBeats = 2;
  localparam int unsigned SymbolRecords = 8;
  localparam int unsigned RecordBeatBits = 7;

  localparam int unsigned MaxBurstBeats = 16;
  localparam int unsigned MaxOutstanding = 4;
  localparam int unsigned PageBytes = 4096;

  typedef logic [RingPtrBits-1:0] bz_ring_ptr_t;
  typedef logic [BeatBits-1:0] bz_dma_beat_t;
  typedef logic [RecordBeatBits-1:0] bz_record_beats_t;

  // Work for the write-data side, in the order of the addresses. A burst
  // sends its beats, a skip throws away the rest of a measurement record up
  // to its last beat, and a release frees a dump or symbol record that was
  // dropped or cut short.
  typedef enum logic [1:0] {
    WORK_BURST   = 2'd0,
    WORK_SKIP    = 2'd1,
    WORK_RELEASE = 2'd2
  } bz_dma_work_e;

  typedef struct packed {
    bz_dma_work_e        kind;
    logic [RingBits-1:0] ring;
    logic [4:0]          beats;
    logic                record_end;
  } bz_dma_work_t;

  // Label of an outstanding burst for its write response
  typedef struct packed {
    logic [RingBits-1:0] ring;
    logic                record_end;
    logic                session;
  } bz_dma_tag_t;

endpackage
