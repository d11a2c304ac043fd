kg_fft_engine.v
kg_fft_sdf.v
kg_fft_twiddle.v
kg_fft_combine.v
kg_fft_seq.v
kg_fft_delay.v
kg_fft_round.v
kg_fft_lookup.v
kg_fft_cmul.v
kg_fft_rom.v
