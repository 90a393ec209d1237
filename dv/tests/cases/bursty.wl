# Alternating heavy bursts and quiet phases of a few intervals each, cores
# staggered so the package sees a varying mix
name bursty
profile heavy 1.0 1.2 0.6 1.2 0.3 0.8 0.4 0.3 0.2 0.01 0.8 0.8 0.06 0.003 0.2 0.1
profile quiet 0.35 0.1 0.02 0 0 0.05 0.02 0.01 0.03 0.002 0.1 0.1 0.004 0 0.02 0.3
segment 2665 heavy
segment 4264 quiet
segment 1066 heavy
segment 3198 quiet
stagger 733
