// Status registers and busy compared with the model

import "DPI-C" function void eb_model_status_enable(
  chandle m,
  int reads,
  int busy
);
import "DPI-C" function void eb_model_read_value(
  chandle m,
  int unsigned seen
);
import "DPI-C" function void eb_model_busy_seen(
  chandle m,
  int busy
);
import "DPI-C" function longint eb_model_status_stat(
  chandle m,
  int which
);

localparam int STATUS_PED_COMPARED = 0;
localparam int STATUS_RATE_COMPARED = 1;
localparam int STATUS_RATE_OPEN = 2;
localparam int STATUS_SPY_COMPARED = 3;
localparam int STATUS_SPY_FROZEN = 4;
localparam int STATUS_BUSY_HIGH = 5;
localparam int STATUS_BUSY_LOW = 6;
localparam int STATUS_READS_OPEN = 7;

typedef class eb_status_reads;
