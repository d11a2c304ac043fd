// small build: L1 only, 16 channels, one lane, 4,096-point transforms
localparam integer KG_NB = 1;
localparam integer KG_NCH = 16;
localparam integer KG_NLANE = 1;
localparam integer KG_FFT_LOG2_MAX = 12;
