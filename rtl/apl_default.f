-F apl_sources.f
