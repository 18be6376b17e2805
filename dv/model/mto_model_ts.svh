// Timestamp arithmetic

typedef logic [`MTO_TS_W-1:0] ts_t;

localparam longint unsigned NS_PER_SEC = 64'd1_000_000_000;
localparam longint unsigned UNITS_PER_NS = 64'd65536;
localparam longint unsigned UNITS_PER_SEC = NS_PER_SEC * UNITS_PER_NS;
localparam int TOD_FRAC_W = 48;

// Internal TOD with a 48-bit fraction of a ns
typedef struct packed {
  logic [`MTO_SEC_W-1:0] sec;
  logic [`MTO_NS_W-1:0]  ns;
  logic [47:0]           frac;
} tod_t;

function automatic ts_t ts_make(logic [47:0] sec, logic [29:0] ns, logic [15:0] frac);
  return {sec, ns, frac};
endfunction

function automatic logic [47:0] ts_sec(ts_t t);
  return t[`MTO_TS_SEC];
endfunction

function automatic logic [29:0] ts_ns(ts_t t);
  return t[`MTO_TS_NS];
endfunction

function automatic logic [15:0] ts_frac(ts_t t);
  return t[`MTO_TS_FRAC];
endfunction

// Absolute position in 2^-16 ns, seconds unsigned
function automatic wide_t ts_to_units(ts_t t);
  return wide_t'(t[`MTO_TS_SEC]) * wide_t'(UNITS_PER_SEC) +
         wide_t'(t[`MTO_TS_NS]) * wide_t'(UNITS_PER_NS) + wide_t'(t[`MTO_TS_FRAC]);
endfunction

// Timestamp from 2^-16 ns, seconds modulo 2^48
function automatic ts_t ts_from_units(wide_t u);
  wide_t span, sec, rem;
  span = wide_t'(UNITS_PER_SEC) <<< 48;
  u = u % span;
  if (u < 0) u = u + span;
  sec = u / wide_t'(UNITS_PER_SEC);
  rem = u % wide_t'(UNITS_PER_SEC);
  return {sec[47:0], 30'(rem / wide_t'(UNITS_PER_NS)), 16'(rem % wide_t'(UNITS_PER_NS))};
endfunction

// Add a signed interval in 2^-16 ns with ns wrap and seconds carry or borrow
function automatic ts_t ts_add(ts_t t, wide_t d);
  return ts_from_units(ts_to_units(t) + d);
endfunction

function automatic ts_t ts_sub(ts_t t, wide_t d);
  return ts_from_units(ts_to_units(t) - d);
endfunction

// Difference a - b in 2^-16 ns, seconds difference taken as 48-bit signed
function automatic wide_t ts_diff(ts_t a, ts_t b);
  logic signed [47:0] ds;
  ds = a[`MTO_TS_SEC] - b[`MTO_TS_SEC];
  return wide_t'(ds) * wide_t'(UNITS_PER_SEC) +
         (wide_t'(a[`MTO_TS_NS]) - wide_t'(b[`MTO_TS_NS])) * wide_t'(UNITS_PER_NS) +
         wide_t'(a[`MTO_TS_FRAC]) - wide_t'(b[`MTO_TS_FRAC]);
endfunction

// Offset of a MII lane from lane 0 in 2^-16 ns (0.32 ns per lane, rounded)
function automatic wide_t lane_offset(int lane);
  return wide_t'((longint'(lane) * 64'd2097152 + 64'd50) / 64'd100);
endfunction

// RX timestamp from the TOD at the receiving edge
function automatic ts_t rx_timestamp(ts_t tod_edge, int lane, logic [31:0] rx_lat);
  return ts_add(tod_edge, lane_offset(lane) - wide_t'(rx_lat));
endfunction

// TX timestamp from the TOD of the launching cycle
function automatic ts_t tx_timestamp(ts_t tod_launch, int lane, logic [31:0] tx_lat);
  return ts_add(tod_launch, lane_offset(lane) + wide_t'(tx_lat));
endfunction

// Phase of a clk cycle in 2^-32 T to 2^-16 ns, rounded down (T x 2^16 / 2^32 = 1 / 25600)
function automatic wide_t phase_to_units(logic [31:0] phi);
  return wide_t'(phi) / 25600;
endfunction

// Coarse-fine merge result from the TOD of cycle m and the phase
function automatic ts_t merge_timestamp(ts_t tod_m, logic [31:0] phi);
  return ts_add(tod_m, phase_to_units(phi));
endfunction

// Internal TOD helpers
function automatic ts_t tod_to_ts(tod_t t);
  return {t.sec, t.ns, t.frac[47:32]};
endfunction

function automatic wide_t tod_to_fine(tod_t t);
  return (wide_t'(t.sec) * wide_t'(NS_PER_SEC) + wide_t'(t.ns)) * (wide_t'(1) <<< 48) +
         wide_t'(t.frac);
endfunction

function automatic tod_t tod_from_fine(wide_t u);
  wide_t span, per_sec, sec, rem;
  tod_t t;
  per_sec = wide_t'(NS_PER_SEC) <<< 48;
  span = per_sec <<< 48;
  u = u % span;
  if (u < 0) u = u + span;
  sec = u / per_sec;
  rem = u % per_sec;
  t.sec = sec[47:0];
  t.ns = 30'(rem >>> 48);
  t.frac = rem[47:0];
  return t;
endfunction

// Add a signed amount in 2^-48 ns to the internal TOD
function automatic tod_t tod_add(tod_t t, wide_t d);
  return tod_from_fine(tod_to_fine(t) + d);
endfunction

// One clk period in 2^-48 ns
function automatic wide_t period_fine();
  return (wide_t'(`MTO_T_NS) <<< 48) + wide_t'(`MTO_T_FRAC48);
endfunction

// Grid residue of a TOD in 2^-32 cycles, wrapped to -0.5 .. 0.5 (rounded down)
function automatic logic signed [31:0] tod_residue(tod_t t);
  wide_t sub, cyc;
  sub = (wide_t'(t.ns) <<< 48) + wide_t'(t.frac);
  cyc = (sub * 25) >>> (6 + 16);
  return cyc[31:0];
endfunction

// Seconds as a real number
function automatic real ts_to_real(ts_t t);
  return real'(t[`MTO_TS_SEC]) + real'(t[`MTO_TS_NS]) * 1.0e-9 +
         real'(t[`MTO_TS_FRAC]) * 1.0e-9 / 65536.0;
endfunction

// Exact difference a - b in seconds
function automatic real ts_diff_real(ts_t a, ts_t b);
  wide_t d;
  d = ts_diff(a, b);
  return real'(longint'(d)) * 1.0e-9 / 65536.0;
endfunction

// Timestamp from real seconds, rounded down to 2^-16 ns
function automatic ts_t real_to_ts(real s);
  real whole, rest;
  longint unsigned sec;
  longint unsigned sub_units;
  whole = $floor(s);
  rest = s - whole;
  sec = longint'(whole);
  sub_units = longint'($floor(rest * 1.0e9 * 65536.0));
  if (sub_units >= UNITS_PER_SEC) begin
    sub_units = sub_units - UNITS_PER_SEC;
    sec = sec + 1;
  end
  return {sec[47:0], 30'(sub_units / UNITS_PER_NS), 16'(sub_units % UNITS_PER_NS)};
endfunction

// Interval in 2^-16 ns as real seconds
function automatic real units_to_real(wide_t d);
  return real'(longint'(d)) * 1.0e-9 / 65536.0;
endfunction

function automatic string ts_str(ts_t t);
  return $sformatf("%0d.%09d+%0d/65536", t[`MTO_TS_SEC], t[`MTO_TS_NS], t[`MTO_TS_FRAC]);
endfunction
