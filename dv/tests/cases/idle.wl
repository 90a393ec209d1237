# Cores mostly waiting, clock gated most of the time
name idle
profile idle 0.25 0.05 0.01 0 0 0.03 0.01 0.005 0.02 0.001 0.05 0.05 0.002 0 0.01 0.2
segment 1000 idle
