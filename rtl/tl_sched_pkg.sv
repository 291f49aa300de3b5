// Types shared by the scheduler's modules
package tl_sched_pkg;
  import tl_pkg::*;

  localparam int unsigned NumDirs = 2;
  localparam int unsigned NumHeads = NumDirs * NumClasses;
  localparam int unsigned LinesWidth = $clog2(FitWindow);

  typedef logic [DeficitWidth-1:0] deficit_t;
  typedef logic [NumClasses-1:0] class_mask_t;
  typedef logic [NumHeads-1:0] head_mask_t;
  typedef logic [LinesWidth-1:0] lines_t;

  // The grant of the previous cycle. valid says it took tags or room (a class head or the
  // returned head), pop that it pops a class list (a class head or a deferral). lines is what
  // it takes from the buffer of its home: the lines of a read, one for an atomic.
  typedef struct packed {
    logic    valid;
    logic    pop;
    logic    ret;
    class_t  cls;
    dir_e    dir;
    logic    stream;
    port_t   port;
    axi_id_t id;
    lines_t  lines;
  } inflight_t;

  // A deferral of one of the two cycles before, which the request queue's flags do not show yet
  typedef struct packed {
    logic    valid;
    logic    for_port;
    port_t   port;
    dir_e    dir;
    axi_id_t id;
  } sent_t;

  // Level that won the grant
  typedef enum logic [2:0] {
    LevelWatchdog = 3'd0,
    LevelMinRate  = 3'd1,
    LevelDrr      = 3'd2,
    LevelFifo     = 3'd3,
    LevelReturn   = 3'd4,
    LevelDefer    = 3'd5
  } grant_level_e;

endpackage
