"""Transaction-level reference model of the Veery-NBLDPC decoder."""
