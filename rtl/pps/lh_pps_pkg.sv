// Pulse per second and event capture: configuration and status
package lh_pps_pkg;

  import lh_pkg::*;

  localparam int PPS_LEAD_W = 12;
  localparam int PPS_WIDTH_W = 32;
  localparam int PPS_FIFO_DEPTH = 16;
  localparam int PPS_LEVEL_W = $clog2(PPS_FIFO_DEPTH + 1);

  typedef struct packed {
    logic                   enable;
    logic                   lock_gate;
    logic [PPS_LEAD_W-1:0]  lead;
    logic [PPS_WIDTH_W-1:0] width;
    logic                   evt_enable;
    logic                   evt_pop;
  } pps_cfg_t;

  typedef struct packed {
    logic                   pulse;
    logic                   locked;
    logic [47:0]            last_sec;
    logic                   evt_valid;
    logic [PPS_LEVEL_W-1:0] evt_level;
    ts_t                    evt_time;
    logic [3:0]             evt_epoch;
    logic [CNT_W-1:0]       cnt_pulses;
    logic [CNT_W-1:0]       cnt_events;
    logic [CNT_W-1:0]       cnt_overflow;
    logic                   evt_event;
    logic                   evt_overflow;
  } pps_sts_t;

endpackage
