# Dense vector and matrix kernels with streaming loads
name vector
profile vector 1.0 0.6 0.3 1.6 0.4 0.9 0.4 0.35 0.1 0.005 0.6 0.6 0.08 0.002 0.3 0.1
segment 1000 vector
