"""Transaction-level reference model of Aude-MVS."""
