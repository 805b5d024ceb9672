package ejc_tb_pkg;

  // CELL KINDS
  localparam int KindOnTime = 0;  // arrives before its round closes
  localparam int KindLate = 1;  // sent once its block is on the stream
  localparam int KindMissing = 2;  // never sent
  localparam int KindStray = 3;  // no block at this tile takes it
  localparam int KindAtRelease = 4;  // head sent near the cycle its block is force-released

  // X-ENGINE PATTERNS
  localparam int ReadyAlways = 0;
  localparam int ReadyRandom = 1;
  localparam int ReadyBursts = 2;
  localparam int ReadyStall = 3;  // low for a set number of cycles, then high

endpackage
