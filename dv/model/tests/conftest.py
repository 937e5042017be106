"""Keeps BLAS on one thread: the model's products are small, and on a busy machine extra threads
only wait for one another."""
import os

for name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(name, "1")
