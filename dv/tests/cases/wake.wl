# Short vector and matrix kernels between scalar phases. Each kernel powers
# its unit up when it starts and down when it ends, and the cores of a rail
# start within a few cycles of each other, so the wake requests of a rail
# arrive in bursts.
name wake
profile scalar 1.0 1.4 0.5 0.05 0 0.6 0.3 0.1 0.3 0.02 1.0 1.0 0.02 0.005 0.1 0.2
profile vector 1.0 0.6 0.3 1.6 0 0.9 0.4 0.35 0.1 0.005 0.6 0.6 0.08 0.002 0.3 0.1
profile matrix 1.0 0.4 0.2 0.2 0.8 0.7 0.3 0.4 0.05 0.002 0.4 0.4 0.1 0.002 0.3 0.1
profile fused 1.0 0.5 0.3 1.2 0.6 0.9 0.4 0.4 0.08 0.004 0.5 0.5 0.1 0.002 0.3 0.1
wake vector vector
wake matrix matrix
wake fused vector matrix
segment 300 scalar
segment 500 vector
segment 200 scalar
segment 400 matrix
segment 150 scalar
segment 350 fused
segment 100 matrix
segment 250 scalar
stagger 3
