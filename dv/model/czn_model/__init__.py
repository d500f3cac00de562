"""Reference model of the Chaozhou-NPU numerics, DMA moves and job semantics."""
