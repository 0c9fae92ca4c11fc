// node register offsets
localparam int unsigned NODE_TYPE = 'h0000;
localparam int unsigned NODE_CONFIGURED_ADDRESS = 'h0002;
localparam int unsigned NODE_ETHERTYPE = 'h0004;
localparam int unsigned NODE_PORT_STATUS = 'h0008;
localparam int unsigned NODE_PORT_CONTROL = 'h000A;
localparam int unsigned NODE_ERROR_COUNTERS = 'h000C;
localparam int unsigned NODE_OPENING_TIME = 'h0010;
localparam int unsigned NODE_OUTPUT_CYCLE = 'h0018;
localparam int unsigned NODE_RECEIVE_TIME_0 = 'h0020;
localparam int unsigned NODE_RECEIVE_TIME_1 = 'h0024;
localparam int unsigned NODE_FORWARD_TIME = 'h0028;
localparam int unsigned NODE_RETURN_TIME = 'h002C;
localparam int unsigned NODE_SYSTEM_TIME = 'h0030;
localparam int unsigned NODE_OFFSET = 'h0038;
localparam int unsigned NODE_DELAY = 'h0040;
localparam int unsigned NODE_DC_CONTROL = 'h0044;
localparam int unsigned NODE_MAPPING_WINDOW = 'h0080;
localparam int unsigned NODE_WINDOW_BYTES = 16;
localparam int unsigned NODE_WINDOWS = 8;
localparam int unsigned NODE_PROCESS_DATA = 'h1000;
localparam int unsigned NODE_PROCESS_DATA_BYTES = 'h1000;
localparam logic [15:0] NODE_TYPE_VALUE = 16'h0D01;

// node-side time loop: each reference time sample removes a quarter of the
// error over the next sample interval and puts a sixteenth into the integral
localparam real NODE_LOOP_PROPORTIONAL = 0.25;
localparam real NODE_LOOP_INTEGRAL = 0.0625;
localparam real NODE_RATE_LIMIT = 500.0e-6;

// no frame on either port for this long isolates a node
localparam real NODE_ISOLATION_NS = 2097152.0;
