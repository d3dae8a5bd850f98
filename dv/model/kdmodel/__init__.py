# Kedainiai-PHY reference model
