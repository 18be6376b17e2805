// Request and done handshake

`ifndef TB_HANDSHAKE_SVH
`define TB_HANDSHAKE_SVH

// Handshake flags
`define HANDSHAKE_DECLARE(name) \
  bit name``_req = 0; \
  bit name``_done = 0; \
  bit name``_busy = 0;

// Claim the handshake before writing the request fields. A second caller
// would otherwise overwrite the fields of the request in flight, so it stops
// the simulation instead.
`define HANDSHAKE_CLAIM(name) \
  if (name``_busy) $fatal(1, `"%m: name handshake called while busy with another request`"); \
  name``_busy = 1;

// Hand the request over and wait until the handshake is idle again
`define HANDSHAKE_CALL(name) \
  name``_req = 1; \
  wait (name``_done); \
  name``_req = 0; \
  wait (!name``_done); \
  name``_busy = 0;

// Wait for a request in the worker
`define HANDSHAKE_ACCEPT(name) \
  wait (name``_req);

// Release the caller in the same time step
`define HANDSHAKE_RELEASE(name) \
  name``_done = 1; \
  wait (!name``_req); \
  name``_done = 0;

`endif
