// Power control types
package czn_pwr_pkg;

  localparam int unsigned GATED_UNITS = 5;

  // Gated units, in PWR_STATUS bit order
  localparam int unsigned UNIT_DMA = 0;
  localparam int unsigned UNIT_SPM = 1;
  localparam int unsigned UNIT_MATRIX = 2;
  localparam int unsigned UNIT_QNT = 3;
  localparam int unsigned UNIT_VPU = 4;

  typedef enum logic [2:0] {
    PWR_RUN     = 3'd0,
    PWR_DRAIN   = 3'd1,
    PWR_JUDGE   = 3'd2,
    PWR_DENIED  = 3'd3,
    PWR_STOPPED = 3'd4
  } pwr_state_e;

  // PWR_STATUS register
  typedef struct packed {
    logic [2:0]             reserved_high;
    logic [GATED_UNITS-1:0] clock_enable;
    logic [5:0]             reserved_low;
    logic                   denied;
    logic                   stopped;
  } pwr_status_t;

endpackage
