// Fixed-point helpers

typedef logic signed [127:0] wide_t;

// Round half up and shift right
function automatic wide_t rsh(wide_t x, int s);
  if (s <= 0) return x;
  return (x + (wide_t'(1) <<< (s - 1))) >>> s;
endfunction

// Saturate to w bits signed
function automatic wide_t sat(wide_t x, int w);
  wide_t hi, lo;
  hi = (wide_t'(1) <<< (w - 1)) - 1;
  lo = -(wide_t'(1) <<< (w - 1));
  if (x > hi) return hi;
  if (x < lo) return lo;
  return x;
endfunction

// Limit to -a .. +a
function automatic wide_t clamp(wide_t x, wide_t a);
  if (x > a) return a;
  if (x < -a) return -a;
  return x;
endfunction

function automatic wide_t abs_w(wide_t x);
  return (x < 0) ? -x : x;
endfunction

function automatic int gain_shift(logic [`MTO_GAIN_W-1:0] k);
  return int'($signed(k[22:16]));
endfunction

// Gain register times error, saturated to 64 bits
function automatic wide_t gain(logic [`MTO_GAIN_W-1:0] k, wide_t e);
  wide_t p;
  wide_t r;
  int s;
  s = gain_shift(k);
  p = e * $signed({112'd0, k[15:0]});
  if (s >= 0) r = rsh(p, s);
  else r = p <<< (-s);
  return sat(r, 64);
endfunction

// Pack a gain from a mantissa and a signed shift
function automatic logic [`MTO_GAIN_W-1:0] mk_gain(int mant, int shift);
  logic [6:0] s;
  s = shift[6:0];
  return {s, mant[15:0]};
endfunction

// Real value of a gain register
function automatic real gain_real(logic [`MTO_GAIN_W-1:0] k);
  return real'(k[15:0]) * (2.0 ** (-gain_shift(k)));
endfunction
