// BUS PORT LAYOUT
// Synthesis flattens each bus struct into one vector, first field highest. These are the
// widths of the default bus structs of omp_pkg and the bits of their handshake signals.
localparam int unsigned ApbReqW = 74;
localparam int unsigned ApbRspW = 34;
localparam int unsigned AxiReqW = 304;
localparam int unsigned AxiRspW = 146;

localparam int unsigned ApbPreadyBit = 33;
localparam int unsigned ApbPslverrBit = 0;

localparam int unsigned AxiAwValidBit = 226;
localparam int unsigned AxiWValidBit = 80;
localparam int unsigned AxiBReadyBit = 79;
localparam int unsigned AxiArValidBit = 1;
localparam int unsigned AxiRReadyBit = 0;
