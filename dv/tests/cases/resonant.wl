# Every core swings between vector issue and scalar code with a period of
# five block cycles (about 107 MHz), close to the PDN resonance
name resonant
profile high 1.0 0.9 0.5 1.0 0.2 0.8 0.4 0.3 0.2 0.01 0.8 0.8 0.05 0.003 0.2 0.05
profile low 1.0 0.5 0.3 0.2 0.0 0.4 0.2 0.1 0.2 0.01 0.6 0.6 0.02 0.001 0.1 0.3
segment 3 high
segment 2 low
