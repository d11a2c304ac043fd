// large build: L1 and L5, 64 channels, four lanes, 16,384-point transforms
localparam integer KG_NB = 2;
localparam integer KG_NCH = 64;
localparam integer KG_NLANE = 4;
localparam integer KG_FFT_LOG2_MAX = 14;
