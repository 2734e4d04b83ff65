// Flash scheduler types and sizes
package hsw_sched_pkg;
  import hsw_pkg::*;

  // Op table split into one bank per channel
  localparam int unsigned BankOps = FlashOps / NumChannels;
  localparam int unsigned BankIdWidth = $clog2(BankOps);
  localparam int unsigned SlotWidth = $clog2(DiesPerChannel);
  localparam int unsigned UnitIdxWidth = $clog2(DiePageUnits);

  // Op age per die, wide enough for a full bank
  localparam int unsigned StampWidth = BankIdWidth + 1;

  // Host-read pool
  localparam int unsigned HostReadSlots = 64;
  localparam int unsigned HostReadIdWidth = $clog2(HostReadSlots);

  // Reads in a row on one die before a waiting op gets its turn
  localparam int unsigned StreakLimit = 64;
  localparam int unsigned StreakWidth = $clog2(StreakLimit) + 1;

  // Queue classes in priority order
  typedef enum logic [1:0] {
    ClassHostProg = 2'd0,
    ClassGcRead   = 2'd1,
    ClassGcProg   = 2'd2,
    ClassErase    = 2'd3
  } op_class_e;

  localparam int unsigned NumClasses = 4;

  // Completion lanes
  localparam int unsigned LaneHostRead = 0;
  localparam int unsigned LaneGcBeat = 1;
  localparam int unsigned LaneProg = 2;
  localparam int unsigned LaneErase = 3;
  localparam int unsigned LaneSys = 4;
  localparam int unsigned NumLanes = 5;

  // System op payload, kept per die until the op goes out
  localparam int unsigned SysUnitBytes = 4096;

  typedef struct packed {
    fop_opcode_e             opcode;
    logic [NumPlanes-1:0]    plane_mask;
    logic [BlockWidth-1:0]   block;
    logic [PageWidth-1:0]    page;
    logic [DiePageUnits-1:0] unit_mask;
    dram_addr_t              dram_base;
    logic                    spare_only;
    spare_t                  spare;
  } sys_entry_t;

  typedef struct packed {
    op_class_e                                  op_class;
    logic [SlotWidth-1:0]                       slot;
    logic [BlockWidth-1:0]                      block;
    logic [PageWidth-1:0]                       page;
    logic [NumPlanes-1:0]                       plane_mask;
    logic [DiePageUnits-1:0]                    unit_mask;
    logic [DiePageUnits-1:0][GcBufIdxWidth-1:0] buf_idx;
    logic [GcReadIdWidth-1:0]                   gc_id;
    logic [StageIdWidth-1:0]                    stage_id;
  } sched_op_t;

  // Die bits are implied by the list the entry sits on
  typedef struct packed {
    logic [BlockWidth-1:0] block;
    logic [PageWidth-1:0]  page;
    logic [PlaneWidth-1:0] plane;
    logic [UnitWidth-1:0]  unit;
    handle_t               buf_handle;
    logic [CmdIdWidth-1:0] cmd_id;
  } host_read_entry_t;

  typedef struct packed {
    logic [BankIdWidth-1:0] index;
    logic [StampWidth-1:0]  stamp;
  } bank_link_t;

endpackage
