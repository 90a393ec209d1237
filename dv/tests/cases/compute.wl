# Integer and floating-point code running from the caches
name compute
profile compute 1.0 1.5 0.5 0.05 0 0.6 0.3 0.1 0.3 0.02 1.0 1.0 0.02 0.005 0.1 0.2
segment 1000 compute
