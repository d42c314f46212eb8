This section is being written together with the ego, mapper and grid units.
